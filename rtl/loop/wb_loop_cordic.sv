// =============================================================================
// wb_loop_cordic.sv : iterative vectoring CORDIC and restoring divider
// =============================================================================
module wb_loop_cordic #(
    parameter  int CORDIC_W = 26,
    parameter  int ANGLE_W  = 16,
    parameter  int DIV_W    = 35,
    localparam int STEPS    = 16,
    localparam int STEP_W   = 4
) (
    input logic clk,
    input logic rst_n,

    // one run per start, results held from STEPS + 1 cycles after it
    input logic                       start,
    input logic                       divide,
    input logic                       four_quadrant,
    input logic signed [CORDIC_W-1:0] x_in,
    input logic signed [CORDIC_W-1:0] y_in,
    input logic        [   DIV_W-1:0] dividend,
    input logic        [   DIV_W-1:0] divisor,

    output logic                       last,
    output logic signed [ ANGLE_W-1:0] angle,
    output logic signed [CORDIC_W-1:0] magnitude,
    output logic        [ ANGLE_W-1:0] quotient
);

  // ---------------------------------------------------------------------------
  // Angle table
  // ---------------------------------------------------------------------------
  localparam logic [STEPS-1:0][ANGLE_W-1:0] ATAN = {
    16'd0,
    16'd1,
    16'd1,
    16'd3,
    16'd5,
    16'd10,
    16'd20,
    16'd41,
    16'd81,
    16'd163,
    16'd326,
    16'd651,
    16'd1297,
    16'd2555,
    16'd4836,
    16'd8192
  };

  localparam logic [ANGLE_W-1:0] HALF_TURN = 16'h8000;

  // ---------------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------------
  logic                      busy_q;
  logic                      divide_q;
  logic                      zero_q;
  logic        [ STEP_W-1:0] step_q;
  logic signed [  DIV_W-1:0] x_q;
  logic signed [  DIV_W-1:0] y_q;
  logic        [ANGLE_W-1:0] z_q;

  // ---------------------------------------------------------------------------
  // Shared adders
  // ---------------------------------------------------------------------------
  // The divider runs on the x adder with the divisor held in y, so both
  // registers are as wide as the remainder of the power discriminator.
  logic signed [  DIV_W-1:0] y_shift;
  logic signed [  DIV_W-1:0] x_shift;
  logic signed [  DIV_W-1:0] x_operand;
  logic                      x_subtract;
  logic signed [  DIV_W-1:0] x_sum;
  logic signed [  DIV_W-1:0] y_sum;
  logic                      y_negative;

  assign y_negative = y_q[DIV_W-1];
  assign y_shift    = y_q >>> step_q;
  assign x_shift    = x_q >>> step_q;
  assign x_operand  = divide_q ? y_q : y_shift;
  assign x_subtract = divide_q || y_negative;
  assign x_sum      = x_subtract ? x_q - x_operand : x_q + x_operand;
  assign y_sum      = y_negative ? y_q + x_shift : y_q - x_shift;

  // ---------------------------------------------------------------------------
  // Pre-rotation
  // ---------------------------------------------------------------------------
  logic                       x_negative_in;
  logic signed [CORDIC_W-1:0] x_rot;
  logic signed [CORDIC_W-1:0] y_rot;

  assign x_negative_in = x_in[CORDIC_W-1];
  assign x_rot         = x_negative_in ? -x_in : x_in;
  assign y_rot         = x_negative_in ? -y_in : y_in;

  // ---------------------------------------------------------------------------
  // Iterations
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy_q <= 1'b0;
      step_q <= '0;
    end else begin
      if (start) begin
        busy_q <= 1'b1;
        step_q <= '0;
      end else if (busy_q) begin
        step_q <= step_q + STEP_W'(1);
        if (step_q == STEP_W'(STEPS - 1)) busy_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      divide_q <= divide;
      zero_q   <= !divide && (x_in == '0) && (y_in == '0);
      if (divide) begin
        x_q <= dividend;
        y_q <= divisor;
        z_q <= '0;
      end else begin
        x_q <= DIV_W'(x_rot);
        y_q <= DIV_W'(y_rot);
        z_q <= (x_negative_in && four_quadrant) ? HALF_TURN : '0;
      end
    end else if (busy_q) begin
      if (divide_q) begin
        // restoring step, one quotient bit per cycle, MSB first
        z_q <= {z_q[ANGLE_W-2:0], !x_sum[DIV_W-1]};
        if (!x_sum[DIV_W-1]) x_q <= x_sum <<< 1;
        else x_q <= x_q <<< 1;
      end else begin
        x_q <= x_sum;
        y_q <= y_sum;
        z_q <= y_negative ? z_q - ATAN[step_q] : z_q + ATAN[step_q];
      end
    end
  end

  assign last      = busy_q && (step_q == STEP_W'(STEPS - 1));
  assign angle     = zero_q ? '0 : z_q;
  assign magnitude = x_q[CORDIC_W-1:0];
  assign quotient  = z_q;

endmodule
