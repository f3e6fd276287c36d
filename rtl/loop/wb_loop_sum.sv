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

  // ---------------------------------------------------------------------------
  // Half adder
  // ---------------------------------------------------------------------------
  // Each half is added in two pieces, the upper one formed for both carries,
  // because a ripple adder of a whole half does not fit the slow corner.
  localparam int PIECE_W = LOW_W / 2;

  function automatic logic [LOW_W:0] add_split(logic [LOW_W-1:0] a, logic [LOW_W-1:0] b,
                                               logic carry);
    logic [      PIECE_W:0] low;
    logic [LOW_W-PIECE_W:0] high;
    logic [LOW_W-PIECE_W:0] high_carry;
    low = {1'b0, a[PIECE_W-1:0]} + {1'b0, b[PIECE_W-1:0]} + (PIECE_W + 1)'(carry);
    high = {1'b0, a[LOW_W-1:PIECE_W]} + {1'b0, b[LOW_W-1:PIECE_W]};
    high_carry = {1'b0, a[LOW_W-1:PIECE_W]} + {1'b0, b[LOW_W-1:PIECE_W]} + (LOW_W - PIECE_W + 1)'(1);
    return {low[PIECE_W] ? high_carry : high, low[PIECE_W-1:0]};
  endfunction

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
  assign low_sum  = add_split(low_base, operand[LOW_W-1:0], carry_in);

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
    if (high_valid_q) high_q <= HIGH_W'(add_split(high_base, high_operand_q, low_carry_q));
  end

  assign sum = {high_q, low_late_q};

endmodule
