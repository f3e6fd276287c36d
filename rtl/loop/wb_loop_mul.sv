// =============================================================================
// wb_loop_mul.sv : shared 16 x 16 multiplier and gain shifter
// =============================================================================
module wb_loop_mul #(
    parameter  int OP_W    = 16,
    parameter  int SHIFT_W = 6,
    parameter  int WIDE_W  = 48,
    parameter  int GAIN_W  = 51,
    parameter  int PROD_W  = 2 * OP_W + 1,
    localparam int FULL_W  = WIDE_W + OP_W
) (
    input logic clk,

    // product of two operands, each signed or unsigned, three cycles later
    input logic            mul_valid,
    input logic [OP_W-1:0] a,
    input logic            a_signed,
    input logic [OP_W-1:0] b,
    input logic            b_signed,

    output logic signed [PROD_W-1:0] product,

    // (product or wide value x 2^16) >> shift, clamped, combinational
    input logic                      shift_wide,
    input logic signed [ WIDE_W-1:0] wide_in,
    input logic        [SHIFT_W-1:0] shift,

    output logic signed [GAIN_W-1:0] gain
);

  localparam logic signed [GAIN_W-1:0] GAIN_MAX = {1'b0, {(GAIN_W - 1) {1'b1}}};
  localparam logic signed [GAIN_W-1:0] GAIN_MIN = {1'b1, {(GAIN_W - 1) {1'b0}}};

  // b splits into an unsigned low part and a signed high part
  localparam int LOW_W = OP_W / 2 + 1;
  localparam int HIGH_W = OP_W + 1 - LOW_W;
  localparam int PART_LOW_W = OP_W + 1 + LOW_W + 1;
  localparam int PART_HIGH_W = PROD_W - LOW_W;

  // ---------------------------------------------------------------------------
  // Operands
  // ---------------------------------------------------------------------------
  logic signed [OP_W:0] a_q;
  logic signed [OP_W:0] b_q;

  always_ff @(posedge clk) begin
    if (mul_valid) begin
      a_q <= {a_signed && a[OP_W-1], a};
      b_q <= {b_signed && b[OP_W-1], b};
    end
  end

  // ---------------------------------------------------------------------------
  // Partial products
  // ---------------------------------------------------------------------------
  // A 17 x 17 product does not fit one cycle at the slow corner, so a is
  // multiplied by the two parts of b first and the parts are added next.
  logic signed [ PART_LOW_W-1:0] part_low_q;
  logic signed [PART_HIGH_W-1:0] part_high_q;
  logic signed [        LOW_W:0] b_low;
  logic signed [     HIGH_W-1:0] b_high;

  assign b_low  = {1'b0, b_q[LOW_W-1:0]};
  assign b_high = b_q[OP_W:LOW_W];

  always_ff @(posedge clk) begin
    part_low_q  <= PART_LOW_W'(a_q * b_low);
    part_high_q <= PART_HIGH_W'(a_q * b_high);
  end

  // ---------------------------------------------------------------------------
  // Product
  // ---------------------------------------------------------------------------
  logic signed [PART_HIGH_W-1:0] product_high;

  assign product_high = part_high_q + PART_HIGH_W'(part_low_q >>> LOW_W);

  always_ff @(posedge clk) begin
    product <= {product_high, part_low_q[LOW_W-1:0]};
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

  always_comb begin
    if (fits) gain = shifted[GAIN_W-1:0];
    else gain = shifted[FULL_W-1] ? GAIN_MIN : GAIN_MAX;
  end

endmodule
