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

  // each operand splits into an unsigned low part and a signed high part
  localparam int LOW_W = (OP_W + 1) / 2;
  localparam int HIGH_W = OP_W + 1 - LOW_W;
  localparam int PIECE_W = (PROD_W + 2) / 3;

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
  // A 17 x 17 product does not fit one cycle at the slow corner, so the four
  // products of the operand parts are registered and added next cycle.
  logic        [   2*LOW_W-1:0] low_low_q;
  logic signed [LOW_W+HIGH_W:0] low_high_q;
  logic signed [LOW_W+HIGH_W:0] high_low_q;
  logic signed [  2*HIGH_W-1:0] high_high_q;

  logic        [     LOW_W-1:0] a_low;
  logic        [     LOW_W-1:0] b_low;
  logic signed [    HIGH_W-1:0] a_high;
  logic signed [    HIGH_W-1:0] b_high;

  assign a_low  = a_q[LOW_W-1:0];
  assign b_low  = b_q[LOW_W-1:0];
  assign a_high = a_q[OP_W:LOW_W];
  assign b_high = b_q[OP_W:LOW_W];

  always_ff @(posedge clk) begin
    low_low_q   <= a_low * b_low;
    low_high_q  <= $signed({1'b0, a_low}) * b_high;
    high_low_q  <= a_high * $signed({1'b0, b_low});
    high_high_q <= a_high * b_high;
  end

  // ---------------------------------------------------------------------------
  // Product
  // ---------------------------------------------------------------------------
  // two carry-save steps, then an adder in three pieces
  logic [PROD_W-1:0] term_0;
  logic [PROD_W-1:0] term_1;
  logic [PROD_W-1:0] term_2;
  logic [PROD_W-1:0] term_3;
  logic [PROD_W-1:0] save_1;
  logic [PROD_W-1:0] carry_1;
  logic [PROD_W-1:0] save_2;
  logic [PROD_W-1:0] carry_2;

  assign term_0  = PROD_W'(low_low_q);
  assign term_1  = PROD_W'(low_high_q) << LOW_W;
  assign term_2  = PROD_W'(high_low_q) << LOW_W;
  assign term_3  = PROD_W'(high_high_q) << (2 * LOW_W);
  assign save_1  = term_0 ^ term_1 ^ term_2;
  assign carry_1 = ((term_0 & term_1) | (term_0 & term_2) | (term_1 & term_2)) << 1;
  assign save_2  = save_1 ^ carry_1 ^ term_3;
  assign carry_2 = ((save_1 & carry_1) | (save_1 & term_3) | (carry_1 & term_3)) << 1;

  logic [PROD_W-1:0] product_sum;

  // the carry out falls outside the product
  /* verilator lint_off PINCONNECTEMPTY */
  wb_add_split #(
      .WIDTH  (PROD_W),
      .PIECE_W(PIECE_W)
  ) u_product_add (
      .a        (save_2),
      .b        (carry_2),
      .carry_in (1'b0),
      .sum      (product_sum),
      .carry_out()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  always_ff @(posedge clk) begin
    product <= product_sum;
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
