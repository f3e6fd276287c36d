// =============================================================================
// wb_code_window.sv : memory code word window of one code
// =============================================================================
module wb_code_window
  import wb_pkg::*;
  import wb_engine_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // setup slot
    input  logic                     setup_fresh,
    input  logic                     setup_en,
    input  logic [       SLOT_W-1:0] setup_slot,
    input  logic [       CHIP_W-1:0] setup_len,
    input  logic [   WORD_IDX_W-1:0] setup_word,
    input  logic [2*CODE_WORD_W-1:0] setup_buf,
    input  logic                     setup_buf_valid,
    output logic                     setup_ready,
    input  logic                     load,

    // code RAM reads
    output logic                   setup_req,
    output logic [CODE_ADDR_W-1:0] setup_addr,
    input  logic                   setup_gnt,
    output logic                   run_req,
    output logic [CODE_ADDR_W-1:0] run_addr,
    input  logic                   run_gnt,
    input  logic                   ret_valid,
    input  logic [CODE_ADDR_W-1:0] ret_addr,
    input  logic [CODE_WORD_W-1:0] ret_data,

    // block at issue
    input  logic                 issue,
    input  logic [    ADV_W-1:0] adv,
    input  logic                 chip_last,
    input  logic                 chip_second_last,
    input  logic [WORD_BITS-1:0] chip_lsb,
    output logic [CHIP_LOOK-1:0] bits,

    // window after the block at issue
    output logic [2*CODE_WORD_W-1:0] final_buf,
    output logic                     final_valid
);

  localparam logic [WORD_FILL_W-1:0] FULL_WORD = WORD_FILL_W'(CODE_WORD_W);

  function automatic logic [WORD_IDX_W-1:0] next_word(input logic [WORD_IDX_W-1:0] word,
                                                      input logic [WORD_IDX_W-1:0] last);
    return (word == last) ? '0 : word + 1'b1;
  endfunction

  // ===========================================================================
  // Slot window: words of the first chip and the two words after it
  // ===========================================================================
  logic                   st_loaded;
  logic                   st_en;
  logic [CODE_ADDR_W-1:0] st_base;
  logic [ WORD_IDX_W-1:0] st_last;
  logic [WORD_FILL_W-1:0] st_fill;
  logic [ WORD_IDX_W-1:0] st_w0;
  logic [ WORD_IDX_W-1:0] st_w1;
  logic [ WORD_IDX_W-1:0] st_w2;
  logic [CODE_WORD_W-1:0] st_s0;
  logic [CODE_WORD_W-1:0] st_s1;
  logic [CODE_WORD_W-1:0] st_s2;
  logic                   st_v0;
  logic                   st_v1;
  logic                   st_v2;
  logic                   st_out;
  logic [     CHIP_W-1:0] setup_len_m1;
  logic                   st_hit0;
  logic                   st_hit1;
  logic                   st_hit2;

  assign setup_len_m1 = setup_len - CHIP_W'(1);
  assign st_w1        = next_word(st_w0, st_last);
  assign st_w2        = next_word(st_w1, st_last);
  assign st_hit0      = ret_valid && !st_v0 && (ret_addr == st_base + CODE_ADDR_W'(st_w0));
  assign st_hit1      = ret_valid && !st_v1 && (ret_addr == st_base + CODE_ADDR_W'(st_w1));
  assign st_hit2      = ret_valid && !st_v2 && (ret_addr == st_base + CODE_ADDR_W'(st_w2));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      st_loaded <= 1'b0;
      st_v0     <= 1'b0;
      st_v1     <= 1'b0;
      st_v2     <= 1'b0;
      st_out    <= 1'b0;
    end else begin
      st_out <= setup_req && setup_gnt;
      if (setup_fresh) begin
        st_loaded <= 1'b1;
        st_v0     <= setup_buf_valid || !setup_en;
        st_v1     <= setup_buf_valid || !setup_en;
        st_v2     <= !setup_en;
      end else begin
        if (load) begin
          st_loaded <= 1'b0;
        end
        st_v0 <= st_v0 || st_hit0;
        st_v1 <= st_v1 || st_hit1;
        st_v2 <= st_v2 || st_hit2;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (setup_fresh) begin
      st_en   <= setup_en;
      st_base <= CODE_ADDR_W'(setup_slot) << 7;
      st_last <= setup_len_m1[CHIP_W-1:WORD_BITS];
      st_fill <= WORD_FILL_W'(setup_len_m1[WORD_BITS-1:0]) + 1'b1;
      st_w0   <= setup_word;
      st_s0   <= setup_buf[CODE_WORD_W-1:0];
      st_s1   <= setup_buf[2*CODE_WORD_W-1:CODE_WORD_W];
    end else begin
      if (st_hit0) begin
        st_s0 <= ret_data;
      end
      if (st_hit1) begin
        st_s1 <= ret_data;
      end
      if (st_hit2) begin
        st_s2 <= ret_data;
      end
    end
  end

  assign setup_ready = st_loaded && st_v0 && st_v1 && st_v2;
  assign setup_req   = st_loaded && st_en && !(st_v0 && st_v1 && st_v2) && !st_out;
  always_comb begin
    if (!st_v0) begin
      setup_addr = st_base + CODE_ADDR_W'(st_w0);
    end else if (!st_v1) begin
      setup_addr = st_base + CODE_ADDR_W'(st_w1);
    end else begin
      setup_addr = st_base + CODE_ADDR_W'(st_w2);
    end
  end

  // ===========================================================================
  // Window of the visit at issue
  // ===========================================================================
  // s0 holds the word of the first chip of the block at issue, s1 and s2 the
  // next two words in code order. Only s0 and s1 go back to the row, so s2 is
  // fetched again at every setup.
  logic                   run_en;
  logic [CODE_ADDR_W-1:0] run_base;
  logic [ WORD_IDX_W-1:0] run_last;
  logic [WORD_FILL_W-1:0] run_fill;
  logic [CODE_WORD_W-1:0] s0;
  logic [CODE_WORD_W-1:0] s1;
  logic [CODE_WORD_W-1:0] s2;
  logic                   v1;
  logic                   v2;
  logic [ WORD_IDX_W-1:0] w1;
  logic [ WORD_IDX_W-1:0] w2;
  logic                   last0;
  logic                   last1;
  logic                   run_out;

  // crossing into the next word, or past a last word of one chip
  logic                   wrap;
  logic                   crossing;
  logic                   skip;
  logic [WORD_FILL_W-1:0] lsb_adv;

  assign wrap    = (chip_last && (adv != '0)) || (chip_second_last && (adv == 2'd2));
  assign lsb_adv = WORD_FILL_W'(chip_lsb) + WORD_FILL_W'(adv);
  assign crossing   = issue && run_en && (wrap || (lsb_adv >= FULL_WORD));
  assign skip    = crossing && chip_second_last && (adv == 2'd2) && (run_fill == WORD_FILL_W'(1));

  logic [CODE_WORD_W-1:0] s0_upd;
  logic [CODE_WORD_W-1:0] s1_upd;
  logic [CODE_WORD_W-1:0] s2_upd;
  logic                   v1_upd;
  logic                   v2_upd;
  logic [ WORD_IDX_W-1:0] w1_upd;
  logic [ WORD_IDX_W-1:0] w2_upd;
  logic                   last0_upd;
  logic                   last1_upd;
  logic                   run_hit1;
  logic                   run_hit2;

  always_comb begin
    s0_upd    = s0;
    s1_upd    = s1;
    s2_upd    = s2;
    v1_upd    = v1;
    v2_upd    = v2;
    w1_upd    = w1;
    w2_upd    = w2;
    last0_upd = last0;
    last1_upd = last1;
    if (skip) begin
      s0_upd    = s2;
      v1_upd    = 1'b0;
      v2_upd    = 1'b0;
      w1_upd    = next_word(w2, run_last);
      w2_upd    = next_word(w1_upd, run_last);
      last0_upd = (w2 == run_last);
      last1_upd = (w1_upd == run_last);
    end else if (crossing) begin
      s0_upd    = s1;
      s1_upd    = s2;
      v1_upd    = v2;
      v2_upd    = 1'b0;
      w1_upd    = w2;
      w2_upd    = next_word(w2, run_last);
      last0_upd = last1;
      last1_upd = (w2 == run_last);
    end

    // a read lands in whichever word still waits for its address
    run_hit1 = ret_valid && !v1_upd && (ret_addr == run_base + CODE_ADDR_W'(w1_upd));
    run_hit2 = ret_valid && !v2_upd && (ret_addr == run_base + CODE_ADDR_W'(w2_upd));
    if (run_hit1) begin
      s1_upd = ret_data;
      v1_upd = 1'b1;
    end
    if (run_hit2) begin
      s2_upd = ret_data;
      v2_upd = 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      run_en  <= 1'b0;
      v1      <= 1'b0;
      v2      <= 1'b0;
      run_out <= 1'b0;
    end else begin
      run_out <= run_req && run_gnt;
      if (load) begin
        run_en <= st_en;
        v1     <= 1'b1;
        v2     <= 1'b1;
      end else begin
        v1 <= v1_upd;
        v2 <= v2_upd;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (load) begin
      run_base <= st_base;
      run_last <= st_last;
      run_fill <= st_fill;
      s0       <= st_s0;
      s1       <= st_s1;
      s2       <= st_s2;
      w1       <= st_w1;
      w2       <= st_w2;
      last0    <= (st_w0 == st_last);
      last1    <= (st_w1 == st_last);
    end else begin
      s0    <= s0_upd;
      s1    <= s1_upd;
      s2    <= s2_upd;
      w1    <= w1_upd;
      w2    <= w2_upd;
      last0 <= last0_upd;
      last1 <= last1_upd;
    end
  end

  assign run_req  = run_en && !(v1 && v2) && !run_out;
  assign run_addr = run_base + CODE_ADDR_W'(v1 ? w2 : w1);

  // ===========================================================================
  // Chips c0, c0 + 1 and c0 + 2 of the block at issue
  // ===========================================================================
  logic [WORD_FILL_W-1:0] fill0;
  logic [WORD_FILL_W-1:0] fill1;
  logic [WORD_FILL_W-1:0] pos1;
  logic [WORD_FILL_W-1:0] pos2;

  assign fill0 = last0 ? run_fill : FULL_WORD;
  assign fill1 = last1 ? run_fill : FULL_WORD;
  assign pos1  = WORD_FILL_W'(chip_lsb) + WORD_FILL_W'(1);
  assign pos2  = WORD_FILL_W'(chip_lsb) + WORD_FILL_W'(2);

  always_comb begin
    bits[0] = s0[chip_lsb];
    bits[1] = (pos1 < fill0) ? s0[pos1[WORD_BITS-1:0]] : s1[0];
    if (pos2 < fill0) begin
      bits[2] = s0[pos2[WORD_BITS-1:0]];
    end else if (pos2 == fill0) begin
      bits[2] = s1[0];
    end else begin
      bits[2] = (fill1 > WORD_FILL_W'(1)) ? s1[1] : s2[0];
    end
  end

  assign final_buf   = {s1_upd, s0_upd};
  assign final_valid = !run_en || v1_upd;

endmodule
