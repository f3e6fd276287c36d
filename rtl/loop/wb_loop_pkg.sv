// =============================================================================
// wb_loop_pkg.sv : loop assist widths and update schedule
// =============================================================================
package wb_loop_pkg;

  // ---------------------------------------------------------------------------
  // Datapath widths
  // ---------------------------------------------------------------------------
  localparam int CORDIC_W = 26;
  localparam int DIVISOR_W = 33;
  localparam int SUM_W = 52;
  localparam int GAIN_W = 51;
  localparam int PRODUCT_W = 33;
  localparam int NORM_W = 16;
  localparam int STEP_W = 7;

  // ---------------------------------------------------------------------------
  // Schedule
  // ---------------------------------------------------------------------------
  // Every update runs the same fixed schedule. A CORDIC run started at step t
  // delivers its result in step t + 16, when the next run is started. A
  // multiplier issue at step m feeds the adder in step m + 4, and a sum whose
  // last operand enters the adder in step s is read in step s + 2.
  localparam logic [STEP_W-1:0] MUL_TO_GAIN = 7'd3;

  // CORDIC runs
  localparam logic [STEP_W-1:0] RUN_ME = 7'd0;
  localparam logic [STEP_W-1:0] RUN_ML = 7'd16;
  localparam logic [STEP_W-1:0] RUN_PLL = 7'd32;
  localparam logic [STEP_W-1:0] RUN_FLL = 7'd48;
  localparam logic [STEP_W-1:0] RUN_END = 7'd64;

  // absolute values: prompt, previous prompt, very early, very late
  localparam logic [STEP_W-1:0] ABS_FIRST = 7'd0;
  localparam logic [STEP_W-1:0] EST_PROMPT = 7'd3;
  localparam logic [STEP_W-1:0] SIDE_VE = 7'd5;
  localparam logic [STEP_W-1:0] SIDE_VL = 7'd6;

  // FLL products and sums
  localparam logic [STEP_W-1:0] FLL_OR_FIRST = 7'd1;
  localparam logic [STEP_W-1:0] FLL_SHIFT = 7'd3;
  localparam logic [STEP_W-1:0] FLL_MUL = 7'd4;
  localparam logic [STEP_W-1:0] FLL_CROSS = 7'd11;
  localparam logic [STEP_W-1:0] FLL_DOT = 7'd13;

  // DLL normalization, products and divider
  localparam logic [STEP_W-1:0] POW_SHIFT = 7'd33;
  localparam logic [STEP_W-1:0] POW_MUL = 7'd34;
  localparam logic [STEP_W-1:0] DLL_SUM = 7'd41;
  localparam logic [STEP_W-1:0] DLL_UP = 7'd43;
  localparam logic [STEP_W-1:0] DLL_DOWN = 7'd45;
  localparam logic [STEP_W-1:0] DLL_QUOTIENT = 7'd62;

  // gain issues
  localparam logic [STEP_W-1:0] MUL_P3 = 7'd64;
  localparam logic [STEP_W-1:0] MUL_F2 = 7'd65;
  localparam logic [STEP_W-1:0] MUL_P2 = 7'd67;
  localparam logic [STEP_W-1:0] MUL_F1 = 7'd68;
  localparam logic [STEP_W-1:0] MUL_P1 = 7'd71;
  localparam logic [STEP_W-1:0] MUL_D2 = 7'd74;
  localparam logic [STEP_W-1:0] MUL_AID_LO = 7'd79;
  localparam logic [STEP_W-1:0] MUL_AID_HI = 7'd80;
  localparam logic [STEP_W-1:0] MUL_D1 = 7'd82;

  // adder operands: carrier, code and aiding sums
  localparam logic [STEP_W-1:0] OP_ACCEL = 7'd67;
  localparam logic [STEP_W-1:0] OP_FREQ = 7'd70;
  localparam logic [STEP_W-1:0] OP_FREQ_ACCEL = 7'd73;
  localparam logic [STEP_W-1:0] OP_CARR = 7'd76;
  localparam logic [STEP_W-1:0] OP_CODE = 7'd77;
  localparam logic [STEP_W-1:0] OP_OUT = 7'd85;
  localparam logic [STEP_W-1:0] OP_OUT_AID = 7'd87;

  // results
  localparam logic [STEP_W-1:0] SAT_ACCEL_STEP = 7'd71;
  localparam logic [STEP_W-1:0] SAT_FREQ_STEP = 7'd75;
  localparam logic [STEP_W-1:0] SAT_CARR_STEP = 7'd78;
  localparam logic [STEP_W-1:0] SAT_CODE_STEP = 7'd80;
  localparam logic [STEP_W-1:0] AID_SUM_STEP = 7'd86;
  localparam logic [STEP_W-1:0] SAT_OUT_STEP = 7'd89;
  localparam logic [STEP_W-1:0] LAST_STEP = 7'd89;

endpackage
