// =============================================================================
// wb_meas_latch.sv : code and carrier latch of a measurement
// =============================================================================
module wb_meas_latch
  import wb_pkg::*;
  import wb_engine_pkg::*;
#(
    parameter int NUM_CHANNELS = 64,
    parameter int NUM_ARMS     = 6
) (
    input logic             clk,
    input logic             rst_n,
          wb_setup_if.unit  setup,
          wb_issue_if.unit  issue,
          wb_latch_if.latch latch,
          wb_final_if.latch final_state,
          wb_meas_if.engine meas
);

  localparam int CH_SEL_W = (NUM_CHANNELS > 1) ? $clog2(NUM_CHANNELS) : 1;
  localparam int OFS_DIFF_W = DELAY_W + 1;
  localparam int BLK_BACK_W = OFS_DIFF_W - SAMPLE_OFS_W;

  // ===========================================================================
  // Visit constants
  // ===========================================================================
  // m - d_P = 8 (MEAS_BLK + back) + code_ofs, with back from -4 to 0
  logic [OFS_DIFF_W-1:0] ofs_diff;
  logic [BLK_BACK_W-1:0] blk_back;
  logic [ BLK_IDX_W-1:0] code_blk_d;
  logic [ BLK_IDX_W-1:0] code_blk;
  logic [ BLK_IDX_W-1:0] rec_blk;

  assign ofs_diff = OFS_DIFF_W'(meas.sample) - OFS_DIFF_W'(prompt_delay(
      NUM_ARMS, setup.cfg.el_spacing, setup.cfg.vv_spacing
  ));
  assign blk_back = ofs_diff[OFS_DIFF_W-1:SAMPLE_OFS_W];
  assign code_blk_d = meas.blk + {{(BLK_IDX_W - BLK_BACK_W) {blk_back[BLK_BACK_W-1]}}, blk_back};

  assign latch.set_code_ofs = ofs_diff[SAMPLE_OFS_W-1:0];
  assign latch.set_sample = meas.sample;

  always_ff @(posedge clk) begin
    if (setup.load) begin
      code_blk <= code_blk_d;
      rec_blk  <= meas.blk;
    end
  end

  // ===========================================================================
  // Pending flag and code part of the visit
  // ===========================================================================
  logic                 pend;
  logic                 hit_code;
  logic                 hit_rec;
  logic                 code_valid;
  logic [   CHIP_W-1:0] code_chip;
  logic [   FRAC_W-1:0] code_frac;
  logic [SEC_IDX_W-1:0] code_sec_idx;
  logic                 code_valid_upd;
  logic [   CHIP_W-1:0] code_chip_upd;
  logic [   FRAC_W-1:0] code_frac_upd;
  logic [SEC_IDX_W-1:0] code_sec_idx_upd;

  assign hit_code = pend && issue.tok_block && (issue.tok_blk == code_blk);
  assign hit_rec  = pend && issue.tok_block && (issue.tok_blk == rec_blk);

  always_comb begin
    code_valid_upd   = code_valid;
    code_chip_upd    = code_chip;
    code_frac_upd    = code_frac;
    code_sec_idx_upd = code_sec_idx;
    if (hit_code) begin
      code_valid_upd   = 1'b1;
      code_chip_upd    = latch.cand_chip;
      code_frac_upd    = latch.cand_frac;
      code_sec_idx_upd = latch.cand_sec_idx;
    end
  end

  // The pending flag is read in the prime cycle, when the channel of the visit
  // is known. A code part kept in the row of a channel that is not pending is
  // stale and is dropped.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pend <= 1'b0;
    end else if (setup.load) begin
      pend <= 1'b0;
    end else if (issue.prime) begin
      pend <= meas.pending[CH_SEL_W'(issue.tok_ch)];
    end else if (hit_rec) begin
      pend <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (setup.load) begin
      code_valid   <= setup.dyn.meas_code_valid;
      code_chip    <= setup.dyn.meas_chip;
      code_frac    <= setup.dyn.meas_frac;
      code_sec_idx <= setup.dyn.meas_sec_idx;
    end else if (issue.prime) begin
      code_valid <= code_valid && meas.pending[CH_SEL_W'(issue.tok_ch)];
    end else begin
      code_valid   <= code_valid_upd && !hit_rec;
      code_chip    <= code_chip_upd;
      code_frac    <= code_frac_upd;
      code_sec_idx <= code_sec_idx_upd;
    end
  end

  // ===========================================================================
  // Record: issue stage, then one stage for the carrier cycle count
  // ===========================================================================
  logic                  r1_valid;
  logic [      CH_W-1:0] r1_ch;
  logic                  r1_code_valid;
  logic [    CHIP_W-1:0] r1_chip;
  logic [    FRAC_W-1:0] r1_frac;
  logic [ SEC_IDX_W-1:0] r1_sec_idx;
  logic [PRIM_CNT_W-1:0] r1_prim_cnt;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      r1_valid        <= 1'b0;
      meas.rec_valid  <= 1'b0;
      meas.code_valid <= 1'b0;
    end else begin
      r1_valid        <= hit_rec;
      meas.rec_valid  <= r1_valid;
      meas.code_valid <= hit_code;
    end
  end

  always_ff @(posedge clk) begin
    if (hit_code) begin
      meas.code_ch <= issue.tok_ch;
    end
    if (hit_rec) begin
      r1_ch         <= issue.tok_ch;
      r1_code_valid <= code_valid_upd;
      r1_chip       <= code_chip_upd;
      r1_frac       <= code_frac_upd;
      r1_sec_idx    <= code_sec_idx_upd;
      r1_prim_cnt   <= latch.cand_prim_cnt;
    end
    if (r1_valid) begin
      meas.rec_ch         <= r1_ch;
      meas.rec_code_valid <= r1_code_valid;
      meas.rec_chip       <= r1_chip;
      meas.rec_frac       <= r1_frac;
      meas.rec_sec_idx    <= r1_sec_idx;
      meas.rec_prim_cnt   <= r1_prim_cnt;
      meas.rec_cycles     <= latch.b1_cycles;
      meas.rec_phase      <= latch.b1_phase;
    end
  end

  // ===========================================================================
  // Visit end
  // ===========================================================================
  assign final_state.meas_code_valid = code_valid_upd && !hit_rec;
  assign final_state.meas_chip       = code_chip_upd;
  assign final_state.meas_frac       = code_frac_upd;
  assign final_state.meas_sec_idx    = code_sec_idx_upd;

endmodule
