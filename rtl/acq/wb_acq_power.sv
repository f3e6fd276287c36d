// =============================================================================
// wb_acq_power.sv : shared squarer and noncoherent sums
// =============================================================================
module wb_acq_power
  import wb_pkg::*;
  import wb_acq_pkg::*;
(
    input  logic                                        clk,
    input  logic                                        rst_n,
    input  logic                                        abort,
    input  logic                                        dump,
    // the segment flags are spent in the correlators
    // verilator lint_off UNUSEDSIGNAL
    input  blk_flags_t                                  dump_flags,
    // verilator lint_on UNUSEDSIGNAL
    input  pass_ctx_t                                   dump_ctx,
    input  logic       [ACQ_CORRELATORS-1:0][COH_W-1:0] hold_i,
    input  logic       [ACQ_CORRELATORS-1:0][COH_W-1:0] hold_q,
    output logic                                        cell_valid,
    output logic       [          POW_W-1:0]            cell_power,
    output logic       [    HYP_LOCAL_W-1:0]            cell_hyp,
    output pass_ctx_t                                   cell_ctx
);

  localparam int HALF_W = 16;
  localparam int TOP_W = MAG_W - HALF_W;

  typedef struct packed {
    logic [HYP_LOCAL_W-1:0] hyp;
    logic                   is_q;
    logic                   noncoh_first;
    logic                   noncoh_last;
    pass_ctx_t              ctx;
  } tag_t;

  // ===========================================================================
  // Read order: I then Q of correlator 0, then correlator 1, ...
  // ===========================================================================
  // Correlator h holds its sums from h cycles after the dump of correlator 0
  // until its next dump, at least 32 cycles later, and is read at 2 h and 2 h + 1.
  logic                   seq_active;
  logic [   SQ_SEQ_W-1:0] seq_idx;
  logic [HYP_LOCAL_W-1:0] seq_hyp;
  tag_t                   seq_tag;

  assign seq_hyp = seq_idx[SQ_SEQ_W-1:1];

  always_ff @(posedge clk) begin
    if (!rst_n || abort) begin
      seq_active <= 1'b0;
      seq_idx    <= '0;
    end else if (dump) begin
      seq_active <= 1'b1;
      seq_idx    <= SQ_SEQ_W'(1);
    end else if (seq_active) begin
      seq_idx <= seq_idx + SQ_SEQ_W'(1);
      if (seq_idx == '1) seq_active <= 1'b0;
    end
  end

  logic                   s0_take;
  logic [HYP_LOCAL_W-1:0] s0_hyp;
  logic                   s0_is_q;

  assign s0_take = dump || seq_active;
  assign s0_hyp  = dump ? '0 : seq_hyp;
  assign s0_is_q = dump ? 1'b0 : seq_idx[0];

  always_comb begin
    seq_tag.hyp          = s0_hyp;
    seq_tag.is_q         = s0_is_q;
    seq_tag.noncoh_first = dump_flags.noncoh_first;
    seq_tag.noncoh_last  = dump_flags.noncoh_last;
    seq_tag.ctx          = dump_ctx;
  end

  // ===========================================================================
  // S1: operand select
  // ===========================================================================
  logic                    s1_valid;
  tag_t                    s1_tag;
  logic signed [COH_W-1:0] s1_x;

  always_ff @(posedge clk) begin
    if (!rst_n || abort) s1_valid <= 1'b0;
    else s1_valid <= s0_take;
  end

  always_ff @(posedge clk) begin
    s1_tag <= seq_tag;
    s1_x   <= s0_is_q ? hold_q[s0_hyp] : hold_i[s0_hyp];
  end

  // ===========================================================================
  // S2: magnitude
  // ===========================================================================
  logic             s2_valid;
  tag_t             s2_tag;
  logic [MAG_W-1:0] s2_mag;

  always_ff @(posedge clk) begin
    if (!rst_n || abort) s2_valid <= 1'b0;
    else s2_valid <= s1_valid;
  end

  always_ff @(posedge clk) begin
    s2_tag <= s1_tag;
    s2_mag <= MAG_W'(s1_x[COH_W-1] ? -s1_x : s1_x);
  end

  // ===========================================================================
  // S3: partial products, no stage wider than 16x16
  // ===========================================================================
  logic                    s3_valid;
  tag_t                    s3_tag;
  logic [    2*HALF_W-1:0] s3_low;
  logic [HALF_W+TOP_W-1:0] s3_mid;
  logic [     2*TOP_W-1:0] s3_top;

  always_ff @(posedge clk) begin
    if (!rst_n || abort) s3_valid <= 1'b0;
    else s3_valid <= s2_valid;
  end

  always_ff @(posedge clk) begin
    s3_tag <= s2_tag;
    s3_low <= s2_mag[HALF_W-1:0] * s2_mag[HALF_W-1:0];
    s3_mid <= s2_mag[HALF_W-1:0] * s2_mag[MAG_W-1:HALF_W];
    s3_top <= s2_mag[MAG_W-1:HALF_W] * s2_mag[MAG_W-1:HALF_W];
  end

  // ===========================================================================
  // S4: square = top 2^32 + mid 2^17 + low
  // ===========================================================================
  logic             s4_valid;
  tag_t             s4_tag;
  logic [POW_W-1:0] s4_square;

  always_ff @(posedge clk) begin
    if (!rst_n || abort) s4_valid <= 1'b0;
    else s4_valid <= s3_valid;
  end

  always_ff @(posedge clk) begin
    s4_tag    <= s3_tag;
    // the top and low products do not overlap, so one add remains
    s4_square <= {s3_top, s3_low} + (POW_W'(s3_mid) << HALF_W + 1);
  end

  // ===========================================================================
  // S5: I^2 + Q^2
  // ===========================================================================
  logic [POW_W-1:0] i_square;
  logic             s5_valid;
  // verilator lint_off UNUSEDSIGNAL
  tag_t             s5_tag;
  // verilator lint_on UNUSEDSIGNAL
  logic [POW_W-1:0] s5_power;

  always_ff @(posedge clk) begin
    if (s4_valid && !s4_tag.is_q) i_square <= s4_square;
  end

  always_ff @(posedge clk) begin
    if (!rst_n || abort) s5_valid <= 1'b0;
    else s5_valid <= s4_valid && s4_tag.is_q;
  end

  always_ff @(posedge clk) begin
    s5_tag   <= s4_tag;
    s5_power <= i_square + s4_square;
  end

  // ===========================================================================
  // S6: noncoherent sums
  // ===========================================================================
  logic [ACQ_CORRELATORS-1:0][POW_W-1:0] noncoh_sum;
  logic [          POW_W-1:0]            noncoh_new;

  assign noncoh_new = (s5_tag.noncoh_first ? '0 : noncoh_sum[s5_tag.hyp]) + s5_power;

  always_ff @(posedge clk) begin
    if (s5_valid) noncoh_sum[s5_tag.hyp] <= noncoh_new;
  end

  always_ff @(posedge clk) begin
    if (!rst_n || abort) cell_valid <= 1'b0;
    else cell_valid <= s5_valid && s5_tag.noncoh_last;
  end

  always_ff @(posedge clk) begin
    cell_power <= noncoh_new;
    cell_hyp   <= s5_tag.hyp;
    cell_ctx   <= s5_tag.ctx;
  end

endmodule
