// =============================================================================
// wb_loop_mul.sv : shared 16 x 16 multiplier and gain shifter
// =============================================================================
module wb_loop_mul #(
    parameter  int OP_W    = 16,
    parameter  int SHIFT_W = 6,
    parameter  int WIDE_W  = 48,
    parameter  int GAIN_W  = 51,
    localparam int PROD_W  = 2 * OP_W + 2,
    localparam int FULL_W  = WIDE_W + OP_W
) (
    input logic clk,

    // product of two operands, each signed or unsigned, two cycles later
    input logic            mul_valid,
    input logic [OP_W-1:0] a,
    input logic            a_signed,
    input logic [OP_W-1:0] b,
    input logic            b_signed,

    output logic signed [PROD_W-1:0] product,

    // (product or wide value x 2^16) >> shift, clamped, one cycle later
    input logic                      shift_wide,
    input logic signed [ WIDE_W-1:0] wide_in,
    input logic        [SHIFT_W-1:0] shift,

    output logic signed [GAIN_W-1:0] gain
);

  localparam logic signed [GAIN_W-1:0] GAIN_MAX = {1'b0, {(GAIN_W - 1) {1'b1}}};
  localparam logic signed [GAIN_W-1:0] GAIN_MIN = {1'b1, {(GAIN_W - 1) {1'b0}}};

  // ---------------------------------------------------------------------------
  // Operands and multiply
  // ---------------------------------------------------------------------------
  // The operands are registered so that the 17 x 17 signed product, which
  // also covers the unsigned operands of the power discriminator and of the
  // low half of the aiding product, has a whole cycle.
  logic signed [OP_W:0] a_q;
  logic signed [OP_W:0] b_q;

  always_ff @(posedge clk) begin
    if (mul_valid) begin
      a_q <= {a_signed && a[OP_W-1], a};
      b_q <= {b_signed && b[OP_W-1], b};
    end
    product <= PROD_W'(a_q * b_q);
  end

  // ---------------------------------------------------------------------------
  // Shift and clamp
  // ---------------------------------------------------------------------------
  logic signed [FULL_W-1:0] scaled;
  logic signed [FULL_W-1:0] shifted;
  logic                     fits;

  assign scaled  = shift_wide ? {wide_in, {OP_W{1'b0}}} : {WIDE_W'(product), {OP_W{1'b0}}};
  assign shifted = scaled >>> shift;
  assign fits    = (shifted[FULL_W-1:GAIN_W-1] == '0) || (shifted[FULL_W-1:GAIN_W-1] == '1);

  always_ff @(posedge clk) begin
    if (fits) gain <= shifted[GAIN_W-1:0];
    else gain <= shifted[FULL_W-1] ? GAIN_MIN : GAIN_MAX;
  end

endmodule
