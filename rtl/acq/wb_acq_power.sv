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

  localparam int BYTE_W = 8;
  localparam int HALF_W = 16;
  localparam int TOP_W = MAG_W - HALF_W;
  localparam int LOW_W = POW_W / 2;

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
  // Every correlator holds its sums from the dump until the next one, at
  // least 32 cycles later, and correlator h is read at 2 h and 2 h + 1.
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
  // S3: partial products, m = a 2^16 + h 2^8 + l
  // ===========================================================================
  logic                    s3_valid;
  tag_t                    s3_tag;
  logic [    2*BYTE_W-1:0] s3_ll;
  logic [    2*BYTE_W-1:0] s3_hl;
  logic [    2*BYTE_W-1:0] s3_hh;
  logic [TOP_W+HALF_W-1:0] s3_ab;
  logic [     2*TOP_W-1:0] s3_aa;
  logic [      BYTE_W-1:0] mag_l;
  logic [      BYTE_W-1:0] mag_h;
  logic [      HALF_W-1:0] mag_b;
  logic [       TOP_W-1:0] mag_a;

  assign mag_l = s2_mag[BYTE_W-1:0];
  assign mag_h = s2_mag[HALF_W-1:BYTE_W];
  assign mag_b = s2_mag[HALF_W-1:0];
  assign mag_a = s2_mag[MAG_W-1:HALF_W];

  always_ff @(posedge clk) begin
    if (!rst_n || abort) s3_valid <= 1'b0;
    else s3_valid <= s2_valid;
  end

  always_ff @(posedge clk) begin
    s3_tag <= s2_tag;
    s3_ll  <= mag_l * mag_l;
    s3_hl  <= mag_h * mag_l;
    s3_hh  <= mag_h * mag_h;
    s3_ab  <= mag_a * mag_b;
    s3_aa  <= mag_a * mag_a;
  end

  // ===========================================================================
  // S4, S5: square = {aa, hh, ll} + hl 2^9 + ab 2^17, in two halves
  // ===========================================================================
  logic [      POW_W-1:0] s3_base;
  logic [      POW_W-1:0] s3_cross_hl;
  logic [      POW_W-1:0] s3_cross_ab;
  logic [      LOW_W+1:0] s4_low;
  logic [POW_W-LOW_W-1:0] s4_base_hi;
  logic [POW_W-LOW_W-1:0] s4_hl_hi;
  logic [POW_W-LOW_W-1:0] s4_ab_hi;
  logic                   s4_valid;
  tag_t                   s4_tag;

  assign s3_base     = {s3_aa, s3_hh, s3_ll};
  assign s3_cross_hl = POW_W'(s3_hl) << (BYTE_W + 1);
  assign s3_cross_ab = POW_W'(s3_ab) << (HALF_W + 1);

  always_ff @(posedge clk) begin
    if (!rst_n || abort) s4_valid <= 1'b0;
    else s4_valid <= s3_valid;
  end

  always_ff @(posedge clk) begin
    s4_tag <= s3_tag;
    s4_low     <= (LOW_W + 2)'(s3_base[LOW_W-1:0]) + (LOW_W + 2)'(s3_cross_hl[LOW_W-1:0])
                  + (LOW_W + 2)'(s3_cross_ab[LOW_W-1:0]);
    s4_base_hi <= s3_base[POW_W-1:LOW_W];
    s4_hl_hi <= s3_cross_hl[POW_W-1:LOW_W];
    s4_ab_hi <= s3_cross_ab[POW_W-1:LOW_W];
  end

  logic             s5_valid;
  tag_t             s5_tag;
  logic [POW_W-1:0] s5_square;

  always_ff @(posedge clk) begin
    if (!rst_n || abort) s5_valid <= 1'b0;
    else s5_valid <= s4_valid;
  end

  always_ff @(posedge clk) begin
    s5_tag <= s4_tag;
    s5_square[LOW_W-1:0] <= s4_low[LOW_W-1:0];
    s5_square[POW_W-1:LOW_W]   <= s4_base_hi + s4_hl_hi + s4_ab_hi + (POW_W - LOW_W)'(s4_low[LOW_W+:2]);
  end

  // ===========================================================================
  // S6, S7: noncoherent sum + I^2 + Q^2, in two halves
  // ===========================================================================
  // The sum of a correlator is fetched a stage early. Its last write was a
  // segment earlier, at least 32 cycles back.
  logic [ACQ_CORRELATORS-1:0][POW_W-1:0] noncoh_sum;
  logic [          POW_W-1:0]            i_square;
  logic [          POW_W-1:0]            prev;
  logic                                  s6_valid;
  // verilator lint_off UNUSEDSIGNAL
  tag_t                                  s6_tag;
  // verilator lint_on UNUSEDSIGNAL
  logic [          LOW_W+1:0]            s6_low;
  logic [    POW_W-LOW_W-1:0]            s6_prev_hi;
  logic [    POW_W-LOW_W-1:0]            s6_iq_hi;
  logic [    POW_W-LOW_W-1:0]            s7_high;

  always_ff @(posedge clk) begin
    if (s5_valid && !s5_tag.is_q) i_square <= s5_square;
    prev <= s4_tag.noncoh_first ? '0 : noncoh_sum[s4_tag.hyp];
  end

  always_ff @(posedge clk) begin
    if (!rst_n || abort) s6_valid <= 1'b0;
    else s6_valid <= s5_valid && s5_tag.is_q;
  end

  always_ff @(posedge clk) begin
    s6_tag <= s5_tag;
    s6_low     <= (LOW_W + 2)'(prev[LOW_W-1:0]) + (LOW_W + 2)'(i_square[LOW_W-1:0])
                  + (LOW_W + 2)'(s5_square[LOW_W-1:0]);
    s6_prev_hi <= prev[POW_W-1:LOW_W];
    s6_iq_hi <= i_square[POW_W-1:LOW_W] + s5_square[POW_W-1:LOW_W];
  end

  assign s7_high = s6_prev_hi + s6_iq_hi + (POW_W - LOW_W)'(s6_low[LOW_W+:2]);

  always_ff @(posedge clk) begin
    if (s6_valid) noncoh_sum[s6_tag.hyp] <= {s7_high, s6_low[LOW_W-1:0]};
  end

  always_ff @(posedge clk) begin
    if (!rst_n || abort) cell_valid <= 1'b0;
    else cell_valid <= s6_valid && s6_tag.noncoh_last;
  end

  always_ff @(posedge clk) begin
    cell_power <= {s7_high, s6_low[LOW_W-1:0]};
    cell_hyp   <= s6_tag.hyp;
    cell_ctx   <= s6_tag.ctx;
  end

endmodule
