// =============================================================================
// wb_acq_code_fill.sv : code buffer fill from the LFSRs or the code RAM
// =============================================================================
module wb_acq_code_fill
  import wb_pkg::*;
  import wb_acq_pkg::*;
#(
    parameter int CODE_ADDR_W = 13
) (
    input  logic                                  clk,
    input  logic                                  rst_n,
    input  logic                                  start,
    input  logic                                  abort,
    // the spacing, integration and secondary fields are for tracking only
    // verilator lint_off UNUSEDSIGNAL
    input  cfg_row_t                              cfg,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                                  data_sel,
           wb_coderam_if.client                   code,
    output logic                                  buf_we,
    output logic                [ BUF_WORD_W-1:0] buf_word,
    output logic                [CODE_WORD_W-1:0] buf_wdata,
    output logic                                  ready
);

  typedef enum logic [1:0] {
    FILL_IDLE   = 2'd0,
    FILL_CHIPS  = 2'd1,
    FILL_WORDS  = 2'd2,
    FILL_EXTEND = 2'd3
  } fill_state_e;

  function automatic logic [LFSR_W-1:0] lfsr_step(input logic [LFSR_W-1:0] state,
                                                  input logic [LFSR_W-1:0] taps);
    return {state[LFSR_W-2:0], ^(state & taps)};
  endfunction

  // ===========================================================================
  // Code constants
  // ===========================================================================
  fill_state_e                   fill_state;
  logic        [     CHIP_W-1:0] len_m1;
  logic        [ BUF_WORD_W-1:0] last_word;
  logic        [ CHIP_OFS_W-1:0] tail;
  logic        [CODE_WORD_W-1:0] tail_mask;
  logic        [CODE_WORD_W-1:0] head_q;
  logic        [CODE_WORD_W-1:0] head_word;

  assign len_m1    = cfg.code_len - CHIP_W'(1);
  assign last_word = BUF_WORD_W'(len_m1 >> CHIP_OFS_W);
  assign tail      = cfg.code_len[CHIP_OFS_W-1:0];
  assign tail_mask = (CODE_WORD_W'(1) << tail) - CODE_WORD_W'(1);

  // ===========================================================================
  // LFSR chips, one per cycle
  // ===========================================================================
  logic [     LFSR_W-1:0] reg_a;
  logic [     LFSR_W-1:0] reg_b;
  logic [     LFSR_W-1:0] reg_b2;
  logic [     LFSR_W-1:0] cnt_a;
  logic [     LFSR_W-1:0] cnt_b;
  logic [     CHIP_W-1:0] chip;
  logic [CODE_WORD_W-1:0] asm_q;
  logic [CODE_WORD_W-1:0] asm_word;
  logic                   chip_bit;
  logic                   reload_a;
  logic                   reload_b;
  logic                   chip_last;
  logic                   word_full;

  assign chip_bit = (^(reg_a & cfg.lfsr_a_out)) ^ (^((data_sel ? reg_b2 : reg_b) & cfg.lfsr_b_out));
  assign reload_a = (cfg.lfsr_a_short != '0) && (cnt_a == cfg.lfsr_a_short - LFSR_W'(1));
  assign reload_b = (cfg.lfsr_b_short != '0) && (cnt_b == cfg.lfsr_b_short - LFSR_W'(1));
  assign chip_last = (chip == len_m1);
  assign word_full = (chip[CHIP_OFS_W-1:0] == '1);

  always_comb begin
    asm_word = asm_q;
    asm_word[chip[CHIP_OFS_W-1:0]] = chip_bit;
  end

  always_ff @(posedge clk) begin
    if (fill_state == FILL_CHIPS) begin
      reg_a  <= reload_a ? cfg.lfsr_a_init : lfsr_step(reg_a, cfg.lfsr_a_taps);
      reg_b  <= reload_b ? cfg.lfsr_b_init : lfsr_step(reg_b, cfg.lfsr_b_taps);
      reg_b2 <= reload_b ? cfg.lfsr_b2_init : lfsr_step(reg_b2, cfg.lfsr_b_taps);
      cnt_a  <= reload_a ? '0 : cnt_a + LFSR_W'(1);
      cnt_b  <= reload_b ? '0 : cnt_b + LFSR_W'(1);
      asm_q  <= asm_word;
    end else begin
      reg_a  <= cfg.lfsr_a_init;
      reg_b  <= cfg.lfsr_b_init;
      reg_b2 <= cfg.lfsr_b2_init;
      cnt_a  <= '0;
      cnt_b  <= '0;
    end
  end

  // ===========================================================================
  // Memory words through the lowest-priority port
  // ===========================================================================
  logic [CODE_ADDR_W-1:0] base;
  logic [ BUF_WORD_W-1:0] issued;
  logic [ BUF_WORD_W-1:0] received;
  logic                   issuing;

  assign base = CODE_ADDR_W'(data_sel ? cfg.data_slot : cfg.track_slot) * CODE_ADDR_W'(SLOT_WORDS);
  assign issuing = (fill_state == FILL_WORDS) && (issued <= last_word);

  assign code.req = issuing;
  assign code.we = 1'b0;
  assign code.addr = base + CODE_ADDR_W'(issued);
  assign code.wdata = '0;

  // ===========================================================================
  // Fill sequence
  // ===========================================================================
  logic got_word;

  assign got_word  = (fill_state == FILL_WORDS) && code.rvalid;
  assign head_word = (fill_state == FILL_CHIPS) ? asm_word : code.rdata;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fill_state <= FILL_IDLE;
      ready      <= 1'b0;
      chip       <= '0;
      issued     <= '0;
      received   <= '0;
    end else if (start) begin
      fill_state <= (cfg.code_src == CODE_SRC_MEMORY) ? FILL_WORDS : FILL_CHIPS;
      ready      <= 1'b0;
      chip       <= '0;
      issued     <= '0;
      received   <= '0;
    end else if (abort) begin
      fill_state <= FILL_IDLE;
    end else begin
      case (fill_state)
        FILL_CHIPS: begin
          chip <= chip + CHIP_W'(1);
          if (chip_last) fill_state <= FILL_EXTEND;
        end
        FILL_WORDS: begin
          if (issuing && code.gnt) issued <= issued + BUF_WORD_W'(1);
          if (got_word) begin
            received <= received + BUF_WORD_W'(1);
            if (received == last_word) fill_state <= FILL_EXTEND;
          end
        end
        FILL_EXTEND: begin
          fill_state <= FILL_IDLE;
          ready      <= 1'b1;
        end
        default: ;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (((fill_state == FILL_CHIPS) && (chip == CHIP_W'(CODE_WORD_W - 1)))
        || (got_word && (received == '0))) begin
      head_q <= head_word;
    end
  end

  // ===========================================================================
  // Buffer writes
  // ===========================================================================
  // The last word of the code is completed with the first chips, and the word
  // after it holds the rest of them, so a read of two words never wraps.
  logic [CODE_WORD_W-1:0] fresh;
  logic                   fresh_last;

  assign fresh      = (fill_state == FILL_CHIPS) ? asm_word : code.rdata;
  assign fresh_last = (fill_state == FILL_CHIPS) ? chip_last : (received == last_word);

  always_comb begin
    buf_we    = 1'b0;
    buf_word  = '0;
    buf_wdata = fresh;
    case (fill_state)
      FILL_CHIPS: begin
        buf_we   = word_full || chip_last;
        buf_word = BUF_WORD_W'(chip >> CHIP_OFS_W);
      end
      FILL_WORDS: begin
        buf_we   = got_word;
        buf_word = received;
      end
      FILL_EXTEND: begin
        buf_we    = 1'b1;
        buf_word  = last_word + BUF_WORD_W'(1);
        buf_wdata = (tail == '0) ? head_q : head_q >> (CODE_WORD_W - int'(tail));
      end
      default: ;
    endcase
    if (fresh_last && (tail != '0) && (fill_state != FILL_EXTEND)) begin
      buf_wdata = (fresh & tail_mask) | (head_q << tail);
    end
  end

endmodule
