// =============================================================================
// wb_acq_corr.sv : sixteen code-phase correlators and holding registers
// =============================================================================
module wb_acq_corr
  import wb_pkg::*;
  import wb_acq_pkg::*;
(
    input  logic                                                                     clk,
    input  logic                                                                     rst_n,
    input  logic                                                                     mix_valid,
    input  blk_flags_t                                                               mix_flags,
    input  pass_ctx_t                                                                mix_ctx,
    input  mix_t       [  BLOCK_SAMPLES-1:0]                                         mix_i,
    input  mix_t       [  BLOCK_SAMPLES-1:0]                                         mix_q,
    input  logic       [        STREAMS-1:0][ACQ_CORRELATORS-1:0][BLOCK_SAMPLES-1:0] taps,
    output logic                                                                     dump,
    output blk_flags_t                                                               dump_flags,
    output pass_ctx_t                                                                dump_ctx,
    output logic       [ACQ_CORRELATORS-1:0][          COH_W-1:0]                    hold_i,
    output logic       [ACQ_CORRELATORS-1:0][          COH_W-1:0]                    hold_q
);

  localparam int LAST = ACQ_CORRELATORS - 1;

  function automatic logic signed [PROD_W-1:0] product(input mix_t value, input logic negate);
    logic [PROD_W-1:0] mag;
    case (value.mag)
      2'd0:    mag = PROD_W'(1);
      2'd1:    mag = PROD_W'(2);
      2'd2:    mag = PROD_W'(3);
      default: mag = PROD_W'(6);
    endcase
    return (value.neg ^ negate) ? -$signed(mag) : $signed(mag);
  endfunction

  function automatic logic signed [TREE_W-1:0] block_sum(input mix_t [BLOCK_SAMPLES-1:0] values,
                                                         input logic [BLOCK_SAMPLES-1:0] replica);
    logic signed [TREE_W-1:0] sum;
    sum = '0;
    for (int n = 0; n < BLOCK_SAMPLES; n++) begin
      sum = sum + TREE_W'(product(values[n], replica[n]));
    end
    return sum;
  endfunction

  // ===========================================================================
  // Correlators, all on the same block
  // ===========================================================================
  logic       tree_valid;
  blk_flags_t tree_flags;
  logic       dumped;

  always_ff @(posedge clk) begin
    if (!rst_n) tree_valid <= 1'b0;
    else tree_valid <= mix_valid;
  end

  always_ff @(posedge clk) begin
    tree_flags <= mix_flags;
  end

  for (genvar h = 0; h <= LAST; h++) begin : g_corr
    logic signed [TREE_W-1:0] tree_i;
    logic signed [TREE_W-1:0] tree_q;
    logic signed [ COH_W-1:0] acc_i;
    logic signed [ COH_W-1:0] acc_q;
    logic signed [ COH_W-1:0] sum_i;
    logic signed [ COH_W-1:0] sum_q;

    // block sums
    always_ff @(posedge clk) begin
      tree_i <= block_sum(mix_i, taps[mix_flags.stream][h]);
      tree_q <= block_sum(mix_q, taps[mix_flags.stream][h]);
    end

    // coherent sums
    assign sum_i = (tree_flags.seg_first ? '0 : acc_i) + COH_W'(tree_i);
    assign sum_q = (tree_flags.seg_first ? '0 : acc_q) + COH_W'(tree_q);

    always_ff @(posedge clk) begin
      if (tree_valid) begin
        acc_i <= sum_i;
        acc_q <= sum_q;
      end
      if (tree_valid && tree_flags.seg_last) begin
        hold_i[h] <= sum_i;
        hold_q[h] <= sum_q;
      end
    end
  end

  assign dumped = tree_valid && tree_flags.seg_last;

  // ===========================================================================
  // Segment end, with its pass
  // ===========================================================================
  pass_ctx_t ctx_q;

  always_ff @(posedge clk) begin
    ctx_q <= mix_ctx;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      dump <= 1'b0;
    end else begin
      dump <= dumped;
    end
  end

  always_ff @(posedge clk) begin
    if (dumped) begin
      dump_flags <= tree_flags;
      dump_ctx   <= ctx_q;
    end
  end

endmodule
