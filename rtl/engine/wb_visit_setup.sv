// =============================================================================
// wb_visit_setup.sv : visit setup slot, rate multiples and block issue
// =============================================================================
module wb_visit_setup
  import wb_pkg::*;
  import wb_engine_pkg::*;
#(
    parameter int NUM_CHANNELS = 64,
    parameter int NUM_ARMS     = 6
) (
    input logic clk,
    input logic rst_n,

    // visit start
    input  logic                             start_valid,
    output logic                             start_ready,
    input  logic      [            CH_W-1:0] start_ch,
    input  logic      [     VISIT_CNT_W-1:0] start_nblk,
    input  cfg_row_t                         start_cfg,
    input  rate_row_t                        start_rate,
    input  dyn_row_t                         start_dyn,
    input  logic      [NUM_ARMS*2*ACC_W-1:0] start_acc,
    input  sec_row_t                         start_sec,
    input  logic      [    NUM_CHANNELS-1:0] stop_mask,

    // block issue report
    output logic                 blk_valid,
    output logic [     CH_W-1:0] blk_ch,
    output logic [BLK_IDX_W-1:0] blk_idx,

    // sample ring read
    output logic                    ring_rd_en,
    output band_e                   ring_rd_band,
    output logic  [RING_ADDR_W-1:0] ring_rd_addr,

    wb_setup_if.setup setup,
    wb_issue_if.ctrl  issue,
    wb_final_if.ctrl  final_state
);

  localparam int CH_SEL_W = (NUM_CHANNELS > 1) ? $clog2(NUM_CHANNELS) : 1;

  typedef enum logic [1:0] {
    ISSUE_IDLE  = 2'd0,
    ISSUE_PRIME = 2'd1,
    ISSUE_RUN   = 2'd2
  } issue_state_e;

  // ===========================================================================
  // Setup slot
  // ===========================================================================
  logic                        slot_full;
  logic                        slot_full_next;
  logic                        slot_fresh;
  logic                        mult_valid;
  logic      [       CH_W-1:0] slot_ch;
  logic      [VISIT_CNT_W-1:0] slot_nblk;
  cfg_row_t                    slot_cfg;
  rate_row_t                   slot_rate;
  dyn_row_t                    slot_dyn;
  sec_row_t                    slot_sec;
  logic      [      TAG_W-1:0] load_tag;
  logic                        accept;
  logic                        load;

  // The ready port has a register of its own, loaded from the slot's next
  // state, so the slot register stays off the block boundary.
  assign accept = start_valid && !slot_full;

  always_comb begin
    slot_full_next = slot_full;
    if (accept) begin
      slot_full_next = 1'b1;
    end else if (load) begin
      slot_full_next = 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot_full <= 1'b0;
      start_ready <= 1'b1;
      slot_fresh <= 1'b0;
      mult_valid <= 1'b0;
      load_tag <= '0;
    end else begin
      slot_fresh  <= accept;
      slot_full   <= slot_full_next;
      start_ready <= !slot_full_next;
      mult_valid  <= slot_full && !accept && !load;
      if (load) begin
        load_tag <= (load_tag == TAG_W'(INIT_DEPTH - 1)) ? '0 : load_tag + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (accept) begin
      slot_ch   <= start_ch;
      slot_nblk <= start_nblk;
      slot_cfg  <= start_cfg;
      slot_rate <= start_rate;
      slot_dyn  <= start_dyn;
      slot_sec  <= start_sec;
    end
  end

  // ===========================================================================
  // Rate multiples, low halves as the slot is filled, high halves a cycle later
  // ===========================================================================
  // Each sum of two shifted rates is split at bit HALF_W. The low half is
  // added from the start row in the cycle the slot takes it and the high half
  // from the slot with the registered carry, so no add is wider than 19 bits
  // and the multiples are ready as early as a single add would have them.
  localparam int HALF_W = 16;
  localparam int CARR_HIGH_W = PHASE_W - HALF_W;
  localparam int CODE_HIGH_W = CODE_MULT_W - HALF_W;
  localparam int PAIRS = 4;

  // operand pairs of the multiples 3, 5, 6 and 7, the second one subtracted for 7
  function automatic logic [PAIRS-1:0][CODE_MULT_W-1:0] pair_a(input logic [CODE_MULT_W-1:0] x);
    return {x << 3, x << 1, x, x};
  endfunction

  function automatic logic [PAIRS-1:0][CODE_MULT_W-1:0] pair_b(input logic [CODE_MULT_W-1:0] x);
    return {~x, x << 2, x << 2, x << 1};
  endfunction

  logic [      7:1][    PHASE_W-1:0] carr_mult;
  logic [      8:1][CODE_MULT_W-1:0] code_mult;
  logic [PAIRS-1:0][CODE_MULT_W-1:0] carr_in_a;
  logic [PAIRS-1:0][CODE_MULT_W-1:0] carr_in_b;
  logic [PAIRS-1:0][CODE_MULT_W-1:0] code_in_a;
  logic [PAIRS-1:0][CODE_MULT_W-1:0] code_in_b;
  logic [PAIRS-1:0][CODE_MULT_W-1:0] carr_a;
  logic [PAIRS-1:0][CODE_MULT_W-1:0] carr_b;
  logic [PAIRS-1:0][CODE_MULT_W-1:0] code_a;
  logic [PAIRS-1:0][CODE_MULT_W-1:0] code_b;
  logic [PAIRS-1:0][       HALF_W:0] carr_low;
  logic [PAIRS-1:0][       HALF_W:0] code_low;
  logic [PAIRS-1:0][       HALF_W:0] carr_low_d;
  logic [PAIRS-1:0][       HALF_W:0] code_low_d;
  logic [PAIRS-1:0][CARR_HIGH_W-1:0] carr_high;
  logic [PAIRS-1:0][CODE_HIGH_W-1:0] code_high;

  assign carr_in_a = pair_a(CODE_MULT_W'(start_rate.carr_freq));
  assign carr_in_b = pair_b(CODE_MULT_W'(start_rate.carr_freq));
  assign code_in_a = pair_a(CODE_MULT_W'(start_rate.code_rate));
  assign code_in_b = pair_b(CODE_MULT_W'(start_rate.code_rate));
  assign carr_a    = pair_a(CODE_MULT_W'(slot_rate.carr_freq));
  assign carr_b    = pair_b(CODE_MULT_W'(slot_rate.carr_freq));
  assign code_a    = pair_a(CODE_MULT_W'(slot_rate.code_rate));
  assign code_b    = pair_b(CODE_MULT_W'(slot_rate.code_rate));

  always_comb begin
    for (int p = 0; p < PAIRS; p++) begin
      carr_low_d[p] = {1'b0, carr_in_a[p][HALF_W-1:0]} + {1'b0, carr_in_b[p][HALF_W-1:0]}
                      + (HALF_W + 1)'(p == PAIRS - 1);
      code_low_d[p] = {1'b0, code_in_a[p][HALF_W-1:0]} + {1'b0, code_in_b[p][HALF_W-1:0]}
                      + (HALF_W + 1)'(p == PAIRS - 1);
      carr_high[p] = carr_a[p][PHASE_W-1:HALF_W] + carr_b[p][PHASE_W-1:HALF_W]
                     + CARR_HIGH_W'(carr_low[p][HALF_W]);
      code_high[p] = code_a[p][CODE_MULT_W-1:HALF_W] + code_b[p][CODE_MULT_W-1:HALF_W]
                     + CODE_HIGH_W'(code_low[p][HALF_W]);
    end
  end

  always_ff @(posedge clk) begin
    if (accept) begin
      carr_low <= carr_low_d;
      code_low <= code_low_d;
    end
  end

  always_ff @(posedge clk) begin
    if (slot_fresh) begin
      carr_mult[3] <= {carr_high[0], carr_low[0][HALF_W-1:0]};
      carr_mult[5] <= {carr_high[1], carr_low[1][HALF_W-1:0]};
      carr_mult[6] <= {carr_high[2], carr_low[2][HALF_W-1:0]};
      carr_mult[7] <= {carr_high[3], carr_low[3][HALF_W-1:0]};
      code_mult[3] <= {code_high[0], code_low[0][HALF_W-1:0]};
      code_mult[5] <= {code_high[1], code_low[1][HALF_W-1:0]};
      code_mult[6] <= {code_high[2], code_low[2][HALF_W-1:0]};
      code_mult[7] <= {code_high[3], code_low[3][HALF_W-1:0]};
    end
  end

  // the power-of-two multiples are shifts of the slot's rate row
  assign carr_mult[1]    = slot_rate.carr_freq;
  assign carr_mult[2]    = slot_rate.carr_freq << 1;
  assign carr_mult[4]    = slot_rate.carr_freq << 2;
  assign code_mult[1]    = CODE_MULT_W'(slot_rate.code_rate);
  assign code_mult[2]    = CODE_MULT_W'(slot_rate.code_rate) << 1;
  assign code_mult[4]    = CODE_MULT_W'(slot_rate.code_rate) << 2;
  assign code_mult[8]    = CODE_MULT_W'(slot_rate.code_rate) << 3;

  assign setup.fresh     = slot_fresh;
  assign setup.cfg       = slot_cfg;
  assign setup.rate      = slot_rate;
  assign setup.dyn       = slot_dyn;
  assign setup.acc_wr    = accept;
  assign setup.acc       = start_acc;
  assign setup.sec       = slot_sec;
  assign setup.carr_mult = carr_mult;
  assign setup.code_mult = code_mult;
  assign setup.load      = load;
  assign setup.tag       = load_tag;

  // ===========================================================================
  // Issue stage
  // ===========================================================================
  issue_state_e                   state;
  logic         [       CH_W-1:0] act_ch;
  band_e                          act_band;
  logic         [  BLK_IDX_W-1:0] act_blk;
  logic         [VISIT_CNT_W-1:0] act_left;
  logic         [VISIT_CNT_W-1:0] act_issued;
  logic         [      TAG_W-1:0] act_tag;
  logic                           running;
  logic                           stop_now;
  logic                           issue_now;
  logic                           last_now;
  logic                           end_now;

  assign running = (state == ISSUE_RUN);
  assign stop_now = running && stop_mask[CH_SEL_W'(act_ch)];
  assign issue_now = running && !stop_mask[CH_SEL_W'(act_ch)];
  assign last_now = issue_now && ((act_left <= VISIT_CNT_W'(1)) || issue.dump_track_now);
  assign end_now = stop_now || last_now;
  assign load = slot_full && mult_valid && setup.code_ready && ((state == ISSUE_IDLE) || end_now);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= ISSUE_IDLE;
    end else if (load) begin
      state <= ISSUE_PRIME;
    end else if (end_now) begin
      state <= ISSUE_IDLE;
    end else if (state == ISSUE_PRIME) begin
      state <= ISSUE_RUN;
    end
  end

  always_ff @(posedge clk) begin
    if (load) begin
      act_ch     <= slot_ch;
      act_band   <= slot_rate.band;
      act_blk    <= slot_dyn.blk_pos;
      act_left   <= slot_nblk;
      act_issued <= '0;
      act_tag    <= load_tag;
    end else if (issue_now) begin
      act_blk    <= act_blk + 1'b1;
      act_left   <= act_left - 1'b1;
      act_issued <= act_issued + 1'b1;
    end
  end

  // token of the issued block, or the only token of an empty visit
  assign issue.prime     = (state == ISSUE_PRIME);
  assign issue.tok_valid = issue_now || (stop_now && (act_issued == '0));
  assign issue.tok_block = issue_now;
  assign issue.tok_first = (act_issued == '0);
  assign issue.tok_tag   = act_tag;
  assign issue.tok_ch    = act_ch;
  assign issue.tok_blk   = act_blk;

  // ring read of the issued block
  assign ring_rd_en      = issue_now;
  assign ring_rd_band    = act_band;
  assign ring_rd_addr    = act_blk[RING_ADDR_W-1:0];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      blk_valid <= 1'b0;
    end else begin
      blk_valid <= issue_now;
    end
  end

  always_ff @(posedge clk) begin
    if (issue_now) begin
      blk_ch  <= act_ch;
      blk_idx <= act_blk;
    end
  end

  // ===========================================================================
  // Visit end report
  // ===========================================================================
  assign final_state.end_now    = end_now;
  assign final_state.ch         = act_ch;
  assign final_state.nblk       = act_issued + VISIT_CNT_W'(issue_now);
  assign final_state.stopped    = stop_now;
  assign final_state.track_dump = last_now && issue.dump_track_now;
  assign final_state.dump_blk   = act_blk;
  assign final_state.blk_pos    = act_blk + BLK_IDX_W'(issue_now);

endmodule
