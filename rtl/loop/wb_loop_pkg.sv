// =============================================================================
// wb_loop_pkg.sv : loop assist widths and update schedule
// =============================================================================
package wb_loop_pkg;

  // ---------------------------------------------------------------------------
  // Datapath widths
  // ---------------------------------------------------------------------------
  localparam int CORDIC_W = 26;
  localparam int DIV_W = 35;
  localparam int SUM_W = 56;
  localparam int GAIN_W = 51;
  localparam int PRODUCT_W = 34;
  localparam int NORM_W = 16;
  localparam int STEP_W = 7;

  // ---------------------------------------------------------------------------
  // Schedule
  // ---------------------------------------------------------------------------
  // Every update runs the same fixed schedule. A CORDIC run started at step t
  // holds its result in step t + 17, when the next run is started. A sum is
  // read two steps after its issue.
  // multiplier operands, product and gain stages
  localparam logic [STEP_W-1:0] PRODUCT_DELAY = 7'd2;
  localparam logic [STEP_W-1:0] GAIN_DELAY = 7'd3;

  localparam logic [STEP_W-1:0] RUN_ME = 7'd0;
  localparam logic [STEP_W-1:0] RUN_ML = 7'd17;
  localparam logic [STEP_W-1:0] RUN_PLL = 7'd34;
  localparam logic [STEP_W-1:0] RUN_FLL = 7'd51;
  localparam logic [STEP_W-1:0] RUN_DIV = 7'd68;
  localparam logic [STEP_W-1:0] RUN_END = 7'd85;

  localparam logic [STEP_W-1:0] FLL_ABS = 7'd0;
  localparam logic [STEP_W-1:0] FLL_LZ = 7'd1;
  localparam logic [STEP_W-1:0] FLL_NORM = 7'd2;
  localparam logic [STEP_W-1:0] FLL_MUL0 = 7'd3;
  localparam logic [STEP_W-1:0] FLL_MUL3 = 7'd6;
  localparam logic [STEP_W-1:0] FLL_CROSS = 7'd9;

  localparam logic [STEP_W-1:0] POW_LZ = 7'd35;
  localparam logic [STEP_W-1:0] POW_NORM = 7'd36;
  localparam logic [STEP_W-1:0] POW_MUL_A = 7'd37;
  localparam logic [STEP_W-1:0] POW_MUL_B = 7'd38;
  localparam logic [STEP_W-1:0] POW_SUM = 7'd40;

  localparam logic [STEP_W-1:0] MUL_P3 = 7'd52;
  localparam logic [STEP_W-1:0] MUL_P2 = 7'd53;
  localparam logic [STEP_W-1:0] MUL_P1 = 7'd54;
  localparam logic [STEP_W-1:0] MUL_F2 = 7'd69;
  localparam logic [STEP_W-1:0] MUL_F1 = 7'd70;
  localparam logic [STEP_W-1:0] SUM_ACCEL = 7'd73;
  localparam logic [STEP_W-1:0] SAT_ACCEL_STEP = 7'd75;
  localparam logic [STEP_W-1:0] SUM_FREQ = 7'd76;
  localparam logic [STEP_W-1:0] SAT_FREQ_STEP = 7'd78;
  localparam logic [STEP_W-1:0] SUM_CARR = 7'd79;
  localparam logic [STEP_W-1:0] SAT_CARR_STEP = 7'd81;
  localparam logic [STEP_W-1:0] AID_DIFF = 7'd82;
  localparam logic [STEP_W-1:0] MUL_AID_LO = 7'd83;
  localparam logic [STEP_W-1:0] MUL_AID_HI = 7'd84;
  localparam logic [STEP_W-1:0] SUM_AID = 7'd86;
  localparam logic [STEP_W-1:0] SHIFT_AID = 7'd88;
  localparam logic [STEP_W-1:0] MUL_D2 = 7'd87;
  localparam logic [STEP_W-1:0] MUL_D1 = 7'd88;
  localparam logic [STEP_W-1:0] SUM_SHADOW = 7'd90;
  localparam logic [STEP_W-1:0] SUM_CODE = 7'd91;
  localparam logic [STEP_W-1:0] SAT_SHADOW_STEP = 7'd92;
  localparam logic [STEP_W-1:0] SAT_CODE_STEP = 7'd93;
  localparam logic [STEP_W-1:0] SUM_OUT = 7'd94;
  localparam logic [STEP_W-1:0] SAT_OUT_STEP = 7'd96;
  localparam logic [STEP_W-1:0] CLAMP_STEP = 7'd97;
  localparam logic [STEP_W-1:0] LAST_STEP = 7'd98;

endpackage
