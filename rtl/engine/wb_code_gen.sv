// =============================================================================
// wb_code_gen.sv : LFSR and memory codes, BOC, secondary code, replica
// =============================================================================
module wb_code_gen
  import wb_pkg::*;
  import wb_engine_pkg::*;
(
    input logic                clk,
    input logic                rst_n,
          wb_setup_if.codegen  setup,
          wb_issue_if.unit     issue,
          wb_marker_if.gen     marker,
          wb_coderam_if.client code,
          wb_replica_if.gen    replica,
          wb_latch_if.gen      latch,
          wb_final_if.gen      final_state
);

  function automatic logic [LFSR_W-1:0] lfsr_step(input logic [LFSR_W-1:0] state,
                                                  input logic [LFSR_W-1:0] taps);
    return {state[LFSR_W-2:0], ^(state & taps)};
  endfunction

  // ===========================================================================
  // Visit constants
  // ===========================================================================
  logic [   LFSR_W-1:0] a_taps;
  logic [   LFSR_W-1:0] a_out;
  logic [   LFSR_W-1:0] a_init;
  logic [   LFSR_W-1:0] a_short_m1;
  logic [   LFSR_W-1:0] a_short_m2;
  logic                 a_short_en;
  logic                 a_short_one;
  logic [   LFSR_W-1:0] b_taps;
  logic [   LFSR_W-1:0] b_out;
  logic [   LFSR_W-1:0] b_init;
  logic [   LFSR_W-1:0] b2_init;
  logic [   LFSR_W-1:0] b_short_m1;
  logic [   LFSR_W-1:0] b_short_m2;
  logic                 b_short_en;
  logic                 b_short_one;
  logic                 from_memory;
  logic                 data_memory;
  logic                 boc_en;
  logic                 sec_en;
  logic [  SEC_MAX-1:0] sec_chips;
  logic [SEC_LEN_W-1:0] sec_len;
  logic                 pass_valid;

  always_ff @(posedge clk) begin
    if (setup.load) begin
      a_taps      <= setup.cfg.lfsr_a_taps;
      a_out       <= setup.cfg.lfsr_a_out;
      a_init      <= setup.cfg.lfsr_a_init;
      a_short_m1  <= setup.cfg.lfsr_a_short - LFSR_W'(1);
      a_short_m2  <= setup.cfg.lfsr_a_short - LFSR_W'(2);
      a_short_en  <= (setup.cfg.lfsr_a_short != '0);
      a_short_one <= (setup.cfg.lfsr_a_short == LFSR_W'(1));
      b_taps      <= setup.cfg.lfsr_b_taps;
      b_out       <= setup.cfg.lfsr_b_out;
      b_init      <= setup.cfg.lfsr_b_init;
      b2_init     <= setup.cfg.lfsr_b2_init;
      b_short_m1  <= setup.cfg.lfsr_b_short - LFSR_W'(1);
      b_short_m2  <= setup.cfg.lfsr_b_short - LFSR_W'(2);
      b_short_en  <= (setup.cfg.lfsr_b_short != '0);
      b_short_one <= (setup.cfg.lfsr_b_short == LFSR_W'(1));
      from_memory <= (setup.cfg.code_src == CODE_SRC_MEMORY);
      data_memory <= (setup.cfg.code_src == CODE_SRC_MEMORY) && setup.cfg.data_en;
      boc_en      <= setup.cfg.boc_en;
      sec_en      <= setup.cfg.sec_en;
      sec_chips   <= setup.sec.sec_chips;
      sec_len     <= setup.sec.sec_len;
      pass_valid  <= setup.dyn.buf_valid;
    end
  end

  // ===========================================================================
  // LFSR double step
  // ===========================================================================
  // The registers and counters hold their values while a memory code runs.
  logic [LFSR_W-1:0] a0;
  logic [LFSR_W-1:0] b0;
  logic [LFSR_W-1:0] b20;
  logic [LFSR_W-1:0] cnt_a0;
  logic [LFSR_W-1:0] cnt_b0;
  logic [LFSR_W-1:0] a1;
  logic [LFSR_W-1:0] b1;
  logic [LFSR_W-1:0] b21;
  logic [LFSR_W-1:0] cnt_a1;
  logic [LFSR_W-1:0] cnt_b1;
  logic [LFSR_W-1:0] a2;
  logic [LFSR_W-1:0] b2;
  logic [LFSR_W-1:0] b22;
  logic [LFSR_W-1:0] cnt_a2;
  logic [LFSR_W-1:0] cnt_b2;
  logic              reload_a1;
  logic              reload_b1;
  logic              reload_a2;
  logic              reload_b2;

  // step into chip c0 + 1, then into chip c0 + 2
  always_comb begin
    reload_a1 = marker.chip_last || (a_short_en && (cnt_a0 == a_short_m1));
    reload_b1 = marker.chip_last || (b_short_en && (cnt_b0 == b_short_m1));
    a1 = reload_a1 ? a_init : lfsr_step(a0, a_taps);
    b1 = reload_b1 ? b_init : lfsr_step(b0, b_taps);
    b21 = reload_b1 ? b2_init : lfsr_step(b20, b_taps);
    cnt_a1 = reload_a1 ? '0 : cnt_a0 + 1'b1;
    cnt_b1 = reload_b1 ? '0 : cnt_b0 + 1'b1;

    reload_a2 = marker.chip_second_last
                || (a_short_en && (reload_a1 ? a_short_one : (cnt_a0 == a_short_m2)));
    reload_b2 = marker.chip_second_last
                || (b_short_en && (reload_b1 ? b_short_one : (cnt_b0 == b_short_m2)));
    a2 = reload_a2 ? a_init : lfsr_step(a1, a_taps);
    b2 = reload_b2 ? b_init : lfsr_step(b1, b_taps);
    b22 = reload_b2 ? b2_init : lfsr_step(b21, b_taps);
    cnt_a2 = reload_a2 ? '0 : cnt_a1 + 1'b1;
    cnt_b2 = reload_b2 ? '0 : cnt_b1 + 1'b1;
  end

  logic [CHIP_LOOK-1:0] lfsr_track;
  logic [CHIP_LOOK-1:0] lfsr_data;
  logic [CHIP_LOOK-1:0] out_a;

  assign out_a[0]      = ^(a0 & a_out);
  assign out_a[1]      = ^(a1 & a_out);
  assign out_a[2]      = ^(a2 & a_out);
  assign lfsr_track[0] = out_a[0] ^ (^(b0 & b_out));
  assign lfsr_track[1] = out_a[1] ^ (^(b1 & b_out));
  assign lfsr_track[2] = out_a[2] ^ (^(b2 & b_out));
  assign lfsr_data[0]  = out_a[0] ^ (^(b20 & b_out));
  assign lfsr_data[1]  = out_a[1] ^ (^(b21 & b_out));
  assign lfsr_data[2]  = out_a[2] ^ (^(b22 & b_out));

  logic [LFSR_W-1:0] a_upd;
  logic [LFSR_W-1:0] b_upd;
  logic [LFSR_W-1:0] b2_upd;
  logic [LFSR_W-1:0] cnt_a_upd;
  logic [LFSR_W-1:0] cnt_b_upd;

  always_comb begin
    a_upd     = a0;
    b_upd     = b0;
    b2_upd    = b20;
    cnt_a_upd = cnt_a0;
    cnt_b_upd = cnt_b0;
    if (issue.tok_block && !from_memory) begin
      case (marker.adv[BLOCK_SAMPLES])
        2'd0: ;
        2'd1: begin
          a_upd     = a1;
          b_upd     = b1;
          b2_upd    = b21;
          cnt_a_upd = cnt_a1;
          cnt_b_upd = cnt_b1;
        end
        default: begin
          a_upd     = a2;
          b_upd     = b2;
          b2_upd    = b22;
          cnt_a_upd = cnt_a2;
          cnt_b_upd = cnt_b2;
        end
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (setup.load) begin
      a0     <= setup.dyn.lfsr_a;
      b0     <= setup.dyn.lfsr_b;
      b20    <= setup.dyn.lfsr_b2;
      cnt_a0 <= setup.dyn.cnt_a;
      cnt_b0 <= setup.dyn.cnt_b;
    end else begin
      a0     <= a_upd;
      b0     <= b_upd;
      b20    <= b2_upd;
      cnt_a0 <= cnt_a_upd;
      cnt_b0 <= cnt_b_upd;
    end
  end

  // ===========================================================================
  // Secondary code index
  // ===========================================================================
  logic [SEC_IDX_W-1:0] sec_idx;
  logic [SEC_IDX_W-1:0] sec_inc;
  logic [SEC_IDX_W-1:0] sec_idx_upd;
  logic                 sec_step;

  assign sec_inc     = ((SEC_LEN_W'(sec_idx) + 1'b1) == sec_len) ? '0 : sec_idx + 1'b1;
  assign sec_step    = issue.tok_block && sec_en && (|marker.epoch[BLOCK_SAMPLES:1]);
  assign sec_idx_upd = sec_step ? sec_inc : sec_idx;

  always_ff @(posedge clk) begin
    if (setup.load) begin
      sec_idx <= setup.dyn.sec_idx;
    end else begin
      sec_idx <= sec_idx_upd;
    end
  end

  // index at the code offset of the measurement, block at issue
  logic [BLOCK_SAMPLES-1:1] meas_epoch_mask;
  logic [BLOCK_SAMPLES-1:1] meas_epoch_mask_d;
  logic                     meas_sec_step;

  always_comb begin
    for (int i = 1; i < BLOCK_SAMPLES; i++) begin
      meas_epoch_mask_d[i] = (SAMPLE_OFS_W'(i) <= latch.set_code_ofs);
    end
  end

  always_ff @(posedge clk) begin
    if (setup.load) begin
      meas_epoch_mask <= meas_epoch_mask_d;
    end
  end

  assign meas_sec_step      = sec_en && (|(marker.epoch[BLOCK_SAMPLES-1:1] & meas_epoch_mask));
  assign latch.cand_sec_idx = meas_sec_step ? sec_inc : sec_idx;

  // ===========================================================================
  // Memory code windows and their code RAM reads
  // ===========================================================================
  logic                     slot_memory;
  logic [    CHIP_LOOK-1:0] mem_track;
  logic [    CHIP_LOOK-1:0] mem_data;
  logic                     track_setup_ready;
  logic                     data_setup_ready;
  logic [2*CODE_WORD_W-1:0] track_final_buf;
  logic [2*CODE_WORD_W-1:0] data_final_buf;
  logic                     track_final_valid;
  logic                     data_final_valid;

  logic                     track_setup_req;
  logic [  CODE_ADDR_W-1:0] track_setup_addr;
  logic                     track_setup_gnt;
  logic                     track_run_req;
  logic [  CODE_ADDR_W-1:0] track_run_addr;
  logic                     track_run_gnt;
  logic                     data_setup_req;
  logic [  CODE_ADDR_W-1:0] data_setup_addr;
  logic                     data_setup_gnt;
  logic                     data_run_req;
  logic [  CODE_ADDR_W-1:0] data_run_addr;
  logic                     data_run_gnt;
  logic [  CODE_ADDR_W-1:0] ret_addr;

  assign slot_memory = (setup.cfg.code_src == CODE_SRC_MEMORY);

  wb_code_window u_track_window (
      .clk             (clk),
      .rst_n           (rst_n),
      .setup_fresh     (setup.fresh),
      .setup_en        (slot_memory),
      .setup_slot      (setup.cfg.track_slot),
      .setup_len       (setup.cfg.code_len),
      .setup_word      (setup.dyn.code_chip[CHIP_W-1:WORD_BITS]),
      .setup_buf       (setup.dyn.buf_track),
      .setup_buf_valid (setup.dyn.buf_valid),
      .setup_ready     (track_setup_ready),
      .load            (setup.load),
      .setup_req       (track_setup_req),
      .setup_addr      (track_setup_addr),
      .setup_gnt       (track_setup_gnt),
      .run_req         (track_run_req),
      .run_addr        (track_run_addr),
      .run_gnt         (track_run_gnt),
      .ret_valid       (code.rvalid),
      .ret_addr        (ret_addr),
      .ret_data        (code.rdata),
      .issue           (issue.tok_block),
      .adv             (marker.adv[BLOCK_SAMPLES]),
      .chip_last       (marker.chip_last),
      .chip_second_last(marker.chip_second_last),
      .chip_lsb        (marker.chip_lsb),
      .bits            (mem_track),
      .final_buf       (track_final_buf),
      .final_valid     (track_final_valid)
  );

  wb_code_window u_data_window (
      .clk             (clk),
      .rst_n           (rst_n),
      .setup_fresh     (setup.fresh),
      .setup_en        (slot_memory && setup.cfg.data_en),
      .setup_slot      (setup.cfg.data_slot),
      .setup_len       (setup.cfg.code_len),
      .setup_word      (setup.dyn.code_chip[CHIP_W-1:WORD_BITS]),
      .setup_buf       (setup.dyn.buf_data),
      .setup_buf_valid (setup.dyn.buf_valid),
      .setup_ready     (data_setup_ready),
      .load            (setup.load),
      .setup_req       (data_setup_req),
      .setup_addr      (data_setup_addr),
      .setup_gnt       (data_setup_gnt),
      .run_req         (data_run_req),
      .run_addr        (data_run_addr),
      .run_gnt         (data_run_gnt),
      .ret_valid       (code.rvalid),
      .ret_addr        (ret_addr),
      .ret_data        (code.rdata),
      .issue           (issue.tok_block),
      .adv             (marker.adv[BLOCK_SAMPLES]),
      .chip_last       (marker.chip_last),
      .chip_second_last(marker.chip_second_last),
      .chip_lsb        (marker.chip_lsb),
      .bits            (mem_data),
      .final_buf       (data_final_buf),
      .final_valid     (data_final_valid)
  );

  assign setup.code_ready = track_setup_ready && data_setup_ready;

  // fixed priority: the slot reads gate the next visit, the running windows
  // have at least 14 blocks of slack
  always_comb begin
    track_setup_gnt = 1'b0;
    data_setup_gnt  = 1'b0;
    track_run_gnt   = 1'b0;
    data_run_gnt    = 1'b0;
    code.addr       = track_setup_addr;
    if (track_setup_req) begin
      track_setup_gnt = code.gnt;
    end else if (data_setup_req) begin
      code.addr      = data_setup_addr;
      data_setup_gnt = code.gnt;
    end else if (track_run_req) begin
      code.addr     = track_run_addr;
      track_run_gnt = code.gnt;
    end else if (data_run_req) begin
      code.addr    = data_run_addr;
      data_run_gnt = code.gnt;
    end
  end

  assign code.req   = track_setup_req || data_setup_req || track_run_req || data_run_req;

  always_ff @(posedge clk) begin
    if (code.req && code.gnt) begin
      ret_addr <= code.addr;
    end
  end

  // ===========================================================================
  // B1: code bits, BOC phase and secondary chips of the block
  // ===========================================================================
  logic                                b1_valid;
  logic                                b1_block;
  logic                                b1_first;
  logic [        TAG_W-1:0]            b1_tag;
  logic [         CH_W-1:0]            b1_ch;
  logic [    BLK_IDX_W-1:0]            b1_blk;
  logic                                b1_pe_valid;
  logic [ SAMPLE_OFS_W-1:0]            b1_pe_ofs;
  logic                                b1_dump_track;
  logic                                b1_dump_data;
  logic [        SEQ_W-1:0]            b1_track_seq;
  logic [        SEQ_W-1:0]            b1_data_seq;
  logic [    CHIP_LOOK-1:0]            b1_code_track;
  logic [    CHIP_LOOK-1:0]            b1_code_data;
  logic [BLOCK_SAMPLES-1:0][ADV_W-1:0] b1_adv;
  logic [BLOCK_SAMPLES-1:0]            b1_boc;
  logic [BLOCK_SAMPLES-1:1]            b1_epoch;
  logic                                b1_sec_cur;
  logic                                b1_sec_next;
  logic                                b1_boc_en;
  logic                                b1_sec_en;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      b1_valid <= 1'b0;
    end else begin
      b1_valid <= issue.tok_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (issue.tok_valid) begin
      b1_block      <= issue.tok_block;
      b1_first      <= issue.tok_first;
      b1_tag        <= issue.tok_tag;
      b1_ch         <= issue.tok_ch;
      b1_blk        <= issue.tok_blk;
      b1_pe_valid   <= marker.pe_valid && issue.tok_block;
      b1_pe_ofs     <= marker.pe_ofs;
      b1_dump_track <= marker.dump_track && issue.tok_block;
      b1_dump_data  <= marker.dump_data && issue.tok_block;
      b1_track_seq  <= marker.track_seq;
      b1_data_seq   <= marker.data_seq;
      b1_code_track <= from_memory ? mem_track : lfsr_track;
      b1_code_data  <= from_memory ? (data_memory ? mem_data : '0) : lfsr_data;
      b1_adv        <= marker.adv[BLOCK_SAMPLES-1:0];
      b1_boc        <= marker.boc;
      b1_epoch      <= marker.epoch[BLOCK_SAMPLES-1:1];
      b1_sec_cur    <= sec_chips[sec_idx];
      b1_sec_next   <= sec_chips[sec_inc];
      b1_boc_en     <= boc_en;
      b1_sec_en     <= sec_en;
    end
  end

  // ===========================================================================
  // B1: leading replica assembly
  // ===========================================================================
  logic [BLOCK_SAMPLES-1:0] rep_track;
  logic [BLOCK_SAMPLES-1:0] rep_data;

  always_comb begin
    logic after_epoch;
    logic sub;
    after_epoch = 1'b0;
    for (int i = 0; i < BLOCK_SAMPLES; i++) begin
      if (i > 0) begin
        after_epoch = after_epoch || b1_epoch[i];
      end
      sub = b1_boc_en && b1_boc[i];
      rep_track[i] = b1_code_track[b1_adv[i]] ^ sub
                     ^ (b1_sec_en && (after_epoch ? b1_sec_next : b1_sec_cur));
      rep_data[i] = b1_code_data[b1_adv[i]] ^ sub;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      replica.tok_valid <= 1'b0;
    end else begin
      replica.tok_valid <= b1_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (b1_valid) begin
      replica.tok_block  <= b1_block;
      replica.tok_first  <= b1_first;
      replica.tok_tag    <= b1_tag;
      replica.tok_ch     <= b1_ch;
      replica.tok_blk    <= b1_blk;
      replica.track      <= rep_track;
      replica.data       <= rep_data;
      replica.pe_valid   <= b1_pe_valid;
      replica.pe_ofs     <= b1_pe_ofs;
      replica.dump_track <= b1_dump_track;
      replica.dump_data  <= b1_dump_data;
      replica.track_seq  <= b1_track_seq;
      replica.data_seq   <= b1_data_seq;
    end
  end

  // ===========================================================================
  // Visit end
  // ===========================================================================
  assign final_state.lfsr_a = a_upd;
  assign final_state.lfsr_b = b_upd;
  assign final_state.lfsr_b2 = b2_upd;
  assign final_state.cnt_a = cnt_a_upd;
  assign final_state.cnt_b = cnt_b_upd;
  assign final_state.sec_idx = sec_idx_upd;
  assign final_state.buf_track = track_final_buf;
  assign final_state.buf_data = data_final_buf;
  assign final_state.buf_valid = from_memory ? (track_final_valid && data_final_valid) : pass_valid;

endmodule
