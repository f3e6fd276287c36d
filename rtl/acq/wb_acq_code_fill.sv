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
  logic        [     CHIP_W-1:0] len_m2;
  logic        [ BUF_WORD_W-1:0] last_word;
  logic        [ CHIP_OFS_W-1:0] tail;
  logic        [CODE_WORD_W-1:0] tail_mask;
  logic        [CODE_WORD_W-1:0] head_q;
  logic        [CODE_WORD_W-1:0] head_word;

  // the code length is written only while the unit is idle
  always_ff @(posedge clk) begin
    len_m2    <= cfg.code_len - CHIP_W'(2);
    last_word <= BUF_WORD_W'((cfg.code_len - CHIP_W'(1)) >> CHIP_OFS_W);
    tail      <= cfg.code_len[CHIP_OFS_W-1:0];
    tail_mask <= (CODE_WORD_W'(1) << cfg.code_len[CHIP_OFS_W-1:0]) - CODE_WORD_W'(1);
  end

  // ===========================================================================
  // LFSR chips, two per cycle
  // ===========================================================================
  typedef struct packed {
    logic [LFSR_W-1:0] a;
    logic [LFSR_W-1:0] b;
    logic [LFSR_W-1:0] b2;
    logic [LFSR_W-1:0] cnt_a;
    logic [LFSR_W-1:0] cnt_b;
  } lfsr_state_t;

  // short-cycle ends, constant through a fill
  logic              short_a_en;
  logic              short_b_en;
  logic [LFSR_W-1:0] short_a_last;
  logic [LFSR_W-1:0] short_b_last;

  always_ff @(posedge clk) begin
    short_a_en   <= (cfg.lfsr_a_short != '0);
    short_b_en   <= (cfg.lfsr_b_short != '0);
    short_a_last <= cfg.lfsr_a_short - LFSR_W'(1);
    short_b_last <= cfg.lfsr_b_short - LFSR_W'(1);
  end

  function automatic lfsr_state_t lfsr_next(input lfsr_state_t state);
    lfsr_state_t next;
    logic        reload_a;
    logic        reload_b;
    reload_a = short_a_en && (state.cnt_a == short_a_last);
    reload_b = short_b_en && (state.cnt_b == short_b_last);
    next.a = reload_a ? cfg.lfsr_a_init : lfsr_step(state.a, cfg.lfsr_a_taps);
    next.b = reload_b ? cfg.lfsr_b_init : lfsr_step(state.b, cfg.lfsr_b_taps);
    next.b2 = reload_b ? cfg.lfsr_b2_init : lfsr_step(state.b2, cfg.lfsr_b_taps);
    next.cnt_a = reload_a ? '0 : state.cnt_a + LFSR_W'(1);
    next.cnt_b = reload_b ? '0 : state.cnt_b + LFSR_W'(1);
    return next;
  endfunction

  function automatic logic lfsr_chip(input logic [LFSR_W-1:0] a, input logic [LFSR_W-1:0] b);
    return (^(a & cfg.lfsr_a_out)) ^ (^(b & cfg.lfsr_b_out));
  endfunction

  lfsr_state_t                   lfsr_q;
  lfsr_state_t                   lfsr_odd;
  lfsr_state_t                   lfsr_init;
  logic        [     CHIP_W-1:0] chip;
  logic        [CODE_WORD_W-1:0] asm_q;
  logic        [CODE_WORD_W-1:0] asm_word;
  logic                          chip_last;
  logic                          word_full;

  assign lfsr_init.a     = cfg.lfsr_a_init;
  assign lfsr_init.b     = cfg.lfsr_b_init;
  assign lfsr_init.b2    = cfg.lfsr_b2_init;
  assign lfsr_init.cnt_a = '0;
  assign lfsr_init.cnt_b = '0;

  // chip is even, and the pair holds the last chip when chip >= L - 2
  assign lfsr_odd        = lfsr_next(lfsr_q);
  assign chip_last       = (chip >= len_m2);
  assign word_full       = (chip[CHIP_OFS_W-1:1] == '1);

  always_comb begin
    asm_word = asm_q;
    asm_word[{chip[CHIP_OFS_W-1:1], 1'b0}] = lfsr_chip(lfsr_q.a, data_sel ? lfsr_q.b2 : lfsr_q.b);
    asm_word[{chip[CHIP_OFS_W-1:1], 1'b1}] =
        lfsr_chip(lfsr_odd.a, data_sel ? lfsr_odd.b2 : lfsr_odd.b);
  end

  always_ff @(posedge clk) begin
    if (fill_state == FILL_CHIPS) begin
      lfsr_q <= lfsr_next(lfsr_odd);
      asm_q  <= asm_word;
    end else begin
      lfsr_q <= lfsr_init;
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
  assign code.addr = base + CODE_ADDR_W'(issued);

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
          chip <= chip + CHIP_W'(2);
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
    if (((fill_state == FILL_CHIPS) && (chip == CHIP_W'(CODE_WORD_W - 2)))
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

  logic                   write_we;
  logic [ BUF_WORD_W-1:0] write_word;
  logic [CODE_WORD_W-1:0] write_data;

  always_comb begin
    write_we   = 1'b0;
    write_word = '0;
    write_data = fresh;
    case (fill_state)
      FILL_CHIPS: begin
        write_we   = word_full || chip_last;
        write_word = BUF_WORD_W'(chip >> CHIP_OFS_W);
      end
      FILL_WORDS: begin
        write_we   = got_word;
        write_word = received;
      end
      FILL_EXTEND: begin
        write_we   = 1'b1;
        write_word = last_word + BUF_WORD_W'(1);
        write_data = (tail == '0) ? head_q : head_q >> (CODE_WORD_W - int'(tail));
      end
      default: ;
    endcase
    if (fresh_last && (tail != '0) && (fill_state != FILL_EXTEND)) begin
      write_data = (fresh & tail_mask) | (head_q << tail);
    end
  end

  // The buffer write is registered, because the LFSR chips and the tail merge
  // fill the cycle. The search reads the buffer long after READY.
  always_ff @(posedge clk) begin
    if (!rst_n) buf_we <= 1'b0;
    else buf_we <= write_we;
  end

  always_ff @(posedge clk) begin
    buf_word  <= write_word;
    buf_wdata <= write_data;
  end

endmodule
