// =============================================================================
// wb_loop_cordic.sv : iterative vectoring CORDIC and restoring divider
// =============================================================================
module wb_loop_cordic #(
    parameter  int CORDIC_W  = 26,
    parameter  int ANGLE_W   = 16,
    parameter  int DIVISOR_W = 33,
    localparam int STEPS     = 16,
    localparam int COUNT_W   = 4
) (
    input logic clk,
    input logic rst_n,

    // one run per start, results on the outputs while last is asserted
    input logic                       start,
    input logic                       four_quadrant,
    input logic signed [CORDIC_W-1:0] x_in,
    input logic signed [CORDIC_W-1:0] y_in,

    output logic                       busy,
    output logic                       last,
    output logic signed [ ANGLE_W-1:0] angle,
    output logic signed [CORDIC_W-1:0] magnitude,

    // quotient held from STEPS cycles after divide_start
    input logic                 divisor_load,
    input logic [DIVISOR_W-1:0] divisor_in,
    input logic                 dividend_load,
    input logic [DIVISOR_W-1:0] dividend_in,
    input logic                 divide_start,

    output logic [ANGLE_W-1:0] quotient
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
  // Rotation state
  // ---------------------------------------------------------------------------
  // The iteration index is kept one-hot, so the shifters select on register
  // outputs.
  logic                       busy_q;
  logic                       zero_q;
  logic        [   STEPS-1:0] index_q;
  logic signed [CORDIC_W-1:0] x_q;
  logic signed [CORDIC_W-1:0] y_q;
  logic        [ ANGLE_W-1:0] z_q;

  logic signed [CORDIC_W-1:0] x_shift;
  logic signed [CORDIC_W-1:0] y_shift;
  logic        [ ANGLE_W-1:0] atan;
  logic                       y_negative;
  logic signed [CORDIC_W-1:0] x_sum;
  logic signed [CORDIC_W-1:0] y_sum;
  logic        [ ANGLE_W-1:0] z_sum;

  // upper half formed for both carries of the lower half
  localparam int SPLIT_W = CORDIC_W / 2;

  function automatic logic [CORDIC_W-1:0] add_split(logic [CORDIC_W-1:0] a, logic [CORDIC_W-1:0] b,
                                                    logic carry);
    logic [           SPLIT_W:0] low;
    logic [CORDIC_W-SPLIT_W-1:0] high;
    logic [CORDIC_W-SPLIT_W-1:0] high_carry;
    low = {1'b0, a[SPLIT_W-1:0]} + {1'b0, b[SPLIT_W-1:0]} + (SPLIT_W + 1)'(carry);
    high = a[CORDIC_W-1:SPLIT_W] + b[CORDIC_W-1:SPLIT_W];
    high_carry = a[CORDIC_W-1:SPLIT_W] + b[CORDIC_W-1:SPLIT_W] + (CORDIC_W - SPLIT_W)'(1);
    return {low[SPLIT_W] ? high_carry : high, low[SPLIT_W-1:0]};
  endfunction

  always_comb begin
    x_shift = '0;
    y_shift = '0;
    atan    = '0;
    for (int i = 0; i < STEPS; i++) begin
      if (index_q[i]) begin
        x_shift |= x_q >>> i;
        y_shift |= y_q >>> i;
        atan |= ATAN[i];
      end
    end
  end

  // add or subtract through an inverted operand and a carry in
  assign y_negative = y_q[CORDIC_W-1];
  assign x_sum      = add_split(x_q, y_shift ^ {CORDIC_W{y_negative}}, y_negative);
  assign y_sum      = add_split(y_q, x_shift ^ {CORDIC_W{!y_negative}}, !y_negative);
  assign z_sum      = z_q + (atan ^ {ANGLE_W{y_negative}}) + ANGLE_W'(y_negative);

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
      busy_q  <= 1'b0;
      index_q <= '0;
    end else begin
      if (start) begin
        busy_q  <= 1'b1;
        index_q <= STEPS'(1);
      end else if (busy_q) begin
        index_q <= index_q << 1;
        if (index_q[STEPS-1]) busy_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      zero_q <= (x_in == '0) && (y_in == '0);
      x_q    <= x_rot;
      y_q    <= y_rot;
      z_q    <= (x_negative_in && four_quadrant) ? HALF_TURN : '0;
    end else if (busy_q) begin
      x_q <= x_sum;
      y_q <= y_sum;
      z_q <= z_sum;
    end
  end

  assign busy      = busy_q;
  assign last      = busy_q && index_q[STEPS-1];
  assign angle     = zero_q ? '0 : z_sum;
  assign magnitude = x_sum;

  // ---------------------------------------------------------------------------
  // Divider
  // ---------------------------------------------------------------------------
  // The divider has its own subtractor, so that it runs beside a CORDIC
  // run. The subtractor adds the inverted divisor in three pieces, the upper
  // two formed for both carries, and a carry out of the top means it fits.
  localparam int REM_W = DIVISOR_W + 1;
  localparam int PIECE_W = (REM_W + 2) / 3;
  localparam int TOP_W = REM_W - 2 * PIECE_W;

  logic                 divide_busy_q;
  logic [  COUNT_W-1:0] divide_count_q;
  logic [    REM_W-1:0] remainder_q;
  logic [DIVISOR_W-1:0] divisor_q;
  logic [  ANGLE_W-1:0] quotient_q;

  logic [    REM_W-1:0] inverse;
  logic [    PIECE_W:0] piece_0;
  logic [    PIECE_W:0] piece_1;
  logic [    PIECE_W:0] piece_1_carry;
  logic [      TOP_W:0] piece_2;
  logic [      TOP_W:0] piece_2_carry;
  logic                 carry_mid;
  logic                 fits;
  logic [    REM_W-1:0] difference;

  assign inverse = ~REM_W'(divisor_q);
  assign piece_0 = {1'b0, remainder_q[PIECE_W-1:0]} + {1'b0, inverse[PIECE_W-1:0]}
                   + (PIECE_W + 1)'(1);
  assign piece_1 = {1'b0, remainder_q[2*PIECE_W-1:PIECE_W]} + {1'b0, inverse[2*PIECE_W-1:PIECE_W]};
  assign piece_1_carry = {1'b0, remainder_q[2*PIECE_W-1:PIECE_W]}
                         + {1'b0, inverse[2*PIECE_W-1:PIECE_W]} + (PIECE_W + 1)'(1);
  assign piece_2 = {1'b0, remainder_q[REM_W-1:2*PIECE_W]} + {1'b0, inverse[REM_W-1:2*PIECE_W]};
  assign piece_2_carry = {1'b0, remainder_q[REM_W-1:2*PIECE_W]}
                         + {1'b0, inverse[REM_W-1:2*PIECE_W]} + (TOP_W + 1)'(1);
  assign carry_mid = piece_0[PIECE_W] ? piece_1_carry[PIECE_W] : piece_1[PIECE_W];
  assign fits = carry_mid ? piece_2_carry[TOP_W] : piece_2[TOP_W];
  assign difference = {
    carry_mid ? piece_2_carry[TOP_W-1:0] : piece_2[TOP_W-1:0],
    piece_0[PIECE_W] ? piece_1_carry[PIECE_W-1:0] : piece_1[PIECE_W-1:0],
    piece_0[PIECE_W-1:0]
  };

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      divide_busy_q  <= 1'b0;
      divide_count_q <= '0;
    end else begin
      if (divide_start) begin
        divide_busy_q  <= 1'b1;
        divide_count_q <= '0;
      end else if (divide_busy_q) begin
        divide_count_q <= divide_count_q + COUNT_W'(1);
        if (divide_count_q == COUNT_W'(STEPS - 1)) divide_busy_q <= 1'b0;
      end
    end
  end

  // restoring step, one quotient bit per cycle, MSB first
  always_ff @(posedge clk) begin
    if (divisor_load) divisor_q <= divisor_in;
    if (dividend_load) begin
      remainder_q <= REM_W'(dividend_in);
    end else if (divide_busy_q) begin
      remainder_q <= fits ? difference << 1 : remainder_q << 1;
    end
    if (divide_start) quotient_q <= '0;
    else if (divide_busy_q) quotient_q <= {quotient_q[ANGLE_W-2:0], fits};
  end

  assign quotient = quotient_q;

endmodule
