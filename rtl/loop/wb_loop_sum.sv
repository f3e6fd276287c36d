// =============================================================================
// wb_loop_sum.sv : accumulator with the upper half one cycle behind
// =============================================================================
module wb_loop_sum #(
    parameter  int SUM_W  = 52,
    localparam int LOW_W  = SUM_W / 2,
    localparam int HIGH_W = SUM_W - LOW_W
) (
    input logic clk,

    // one operand per cycle, load starts a new sum
    input logic                    valid,
    input logic                    load,
    input logic signed [SUM_W-1:0] operand,
    input logic                    carry_in,

    // sum of the operands up to two cycles back
    output logic signed [SUM_W-1:0] sum
);

  // ---------------------------------------------------------------------------
  // Low half
  // ---------------------------------------------------------------------------
  logic [ LOW_W-1:0] low_q;
  logic [ LOW_W-1:0] low_base;
  logic [   LOW_W:0] low_sum;
  logic              low_carry_q;
  logic [HIGH_W-1:0] high_operand_q;
  logic              high_valid_q;
  logic              high_load_q;

  assign low_base = load ? '0 : low_q;
  assign low_sum  = {1'b0, low_base} + {1'b0, operand[LOW_W-1:0]} + (LOW_W + 1)'(carry_in);

  always_ff @(posedge clk) begin
    high_valid_q <= valid;
    if (valid) begin
      low_q          <= low_sum[LOW_W-1:0];
      low_carry_q    <= low_sum[LOW_W];
      high_operand_q <= operand[SUM_W-1:LOW_W];
      high_load_q    <= load;
    end
  end

  // ---------------------------------------------------------------------------
  // High half
  // ---------------------------------------------------------------------------
  logic [ LOW_W-1:0] low_late_q;
  logic [HIGH_W-1:0] high_q;
  logic [HIGH_W-1:0] high_base;

  assign high_base = high_load_q ? '0 : high_q;

  always_ff @(posedge clk) begin
    low_late_q <= low_q;
    if (high_valid_q) high_q <= high_base + high_operand_q + HIGH_W'(low_carry_q);
  end

  assign sum = {high_q, low_late_q};

endmodule
