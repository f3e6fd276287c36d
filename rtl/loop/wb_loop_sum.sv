// =============================================================================
// wb_loop_sum.sv : accumulator with the upper half one cycle behind
// =============================================================================
module wb_loop_sum #(
    parameter  int SUM_W  = 52,
    localparam int LOW_W  = SUM_W / 2,
    localparam int HIGH_W = LOW_W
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

  // Each half is added in two pieces, the upper one formed for both carries,
  // because a ripple adder of a whole half does not fit the slow corner.
  localparam int PIECE_W = LOW_W / 2;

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

  wb_add_split #(
      .WIDTH  (LOW_W),
      .PIECE_W(PIECE_W)
  ) u_low_add (
      .a        (low_base),
      .b        (operand[LOW_W-1:0]),
      .carry_in (carry_in),
      .sum      (low_sum[LOW_W-1:0]),
      .carry_out(low_sum[LOW_W])
  );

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

  logic [HIGH_W-1:0] high_sum;

  assign high_base = high_load_q ? '0 : high_q;

  // the carry out of the top half is dropped, so the sum wraps
  /* verilator lint_off PINCONNECTEMPTY */
  wb_add_split #(
      .WIDTH  (HIGH_W),
      .PIECE_W(PIECE_W)
  ) u_high_add (
      .a        (high_base),
      .b        (high_operand_q),
      .carry_in (low_carry_q),
      .sum      (high_sum),
      .carry_out()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  always_ff @(posedge clk) begin
    low_late_q <= low_q;
    if (high_valid_q) high_q <= high_sum;
  end

  assign sum = {high_q, low_late_q};

endmodule
