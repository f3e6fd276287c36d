// =============================================================================
// wb_loop_sum.sv : four-operand adder split over two cycles
// =============================================================================
module wb_loop_sum #(
    parameter  int SUM_W  = 56,
    localparam int LOW_W  = SUM_W / 2,
    localparam int HIGH_W = SUM_W - LOW_W
) (
    input logic clk,

    input logic                    valid,
    input logic signed [SUM_W-1:0] op_a,
    input logic signed [SUM_W-1:0] op_b,
    input logic signed [SUM_W-1:0] op_c,
    input logic signed [SUM_W-1:0] op_d,
    input logic                    carry_in,

    // op_a + op_b + op_c + op_d + carry_in, two cycles after valid
    output logic signed [SUM_W-1:0] sum
);

  // ---------------------------------------------------------------------------
  // Carry-save reduction
  // ---------------------------------------------------------------------------
  // the top bit of each majority vector carries out of the sum
  /* verilator lint_off UNUSEDSIGNAL */
  logic [SUM_W-1:0] major_1;
  logic [SUM_W-1:0] major_2;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [SUM_W-1:0] save_1;
  logic [SUM_W-1:0] carry_1;
  logic [SUM_W-1:0] save_2;
  logic [SUM_W-1:0] carry_2;

  assign save_1  = op_a ^ op_b ^ op_c;
  assign major_1 = (op_a & op_b) | (op_a & op_c) | (op_b & op_c);
  assign carry_1 = {major_1[SUM_W-2:0], 1'b0};
  assign save_2  = save_1 ^ carry_1 ^ op_d;
  assign major_2 = (save_1 & carry_1) | (save_1 & op_d) | (carry_1 & op_d);
  assign carry_2 = {major_2[SUM_W-2:0], 1'b0};

  // ---------------------------------------------------------------------------
  // Low half
  // ---------------------------------------------------------------------------
  logic [   LOW_W:0] low_sum;
  logic [ LOW_W-1:0] low_q;
  logic              low_carry_q;
  logic [HIGH_W-1:0] high_save_q;
  logic [HIGH_W-1:0] high_carry_q;

  assign low_sum = {1'b0, save_2[LOW_W-1:0]} + {1'b0, carry_2[LOW_W-1:0]} + (LOW_W + 1)'(carry_in);

  always_ff @(posedge clk) begin
    if (valid) begin
      low_q        <= low_sum[LOW_W-1:0];
      low_carry_q  <= low_sum[LOW_W];
      high_save_q  <= save_2[SUM_W-1:LOW_W];
      high_carry_q <= carry_2[SUM_W-1:LOW_W];
    end
  end

  // ---------------------------------------------------------------------------
  // High half
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    sum <= {high_save_q + high_carry_q + HIGH_W'(low_carry_q), low_q};
  end

endmodule
