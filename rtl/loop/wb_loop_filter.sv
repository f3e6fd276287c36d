// =============================================================================
// wb_loop_filter.sv : carrier and code loop filters on one accumulator
// =============================================================================
module wb_loop_filter
  import wb_pkg::*;
  import wb_loop_pkg::*;
#(
    parameter int NUM_BANDS = 2
) (
    input logic clk,

    // schedule
    input logic              busy,
    input logic [STEP_W-1:0] step,

    // fields of the request's rows, loaded before the update
    input logic                           rate_load,
    input logic        [      FREQ_W-1:0] carr_word_in,
    input logic        [      FRAC_W-1:0] code_word_in,
    input logic                           loop_load,
    input logic signed [  LOOP_INT_W-1:0] int_freq_in,
    input logic signed [LOOP_ACCEL_W-1:0] int_accel_in,
    input logic signed [  LOOP_INT_W-1:0] int_code_in,
    input logic        [  LOOP_SAT_W-1:0] sat_in,

    // held during the update
    input logic [LOOP_MODE_W-1:0]             mode,
    input logic                               band,
    input logic [  NUM_BANDS-1:0][FREQ_W-1:0] if_word,
    input logic                               carr_applied,
    input logic                               code_applied,

    // DLL magnitudes and shared multiplier
    input  logic        [   CORDIC_W-1:0] mag_e,
    input  logic        [   CORDIC_W-1:0] mag_l,
    input  logic signed [  PRODUCT_W-1:0] product,
    input  logic signed [     GAIN_W-1:0] gain,
    input  logic                          aid_high,
    output logic signed [      SUM_W-1:0] sum,
    output logic        [LOOP_COEF_W-1:0] aid_half,

    // updated fields
    output logic [  LOOP_INT_W-1:0] int_freq,
    output logic [LOOP_ACCEL_W-1:0] int_accel,
    output logic [  LOOP_INT_W-1:0] int_code,
    output logic [  LOOP_SAT_W-1:0] sat,
    output logic [      FREQ_W-1:0] carr_word,
    output logic [      FRAC_W-1:0] code_word
);

  localparam logic signed [LOOP_INT_W-1:0] INT_MAX = {1'b0, {(LOOP_INT_W - 1) {1'b1}}};
  localparam logic signed [LOOP_INT_W-1:0] INT_MIN = {1'b1, {(LOOP_INT_W - 1) {1'b0}}};
  localparam logic signed [LOOP_ACCEL_W-1:0] ACCEL_MAX = {1'b0, {(LOOP_ACCEL_W - 1) {1'b1}}};
  localparam logic signed [LOOP_ACCEL_W-1:0] ACCEL_MIN = {1'b1, {(LOOP_ACCEL_W - 1) {1'b0}}};

  function automatic logic at(logic [STEP_W-1:0] s);
    return busy && (step == s);
  endfunction

  logic mode_carr3;
  logic mode_dll2;
  logic mode_dllpow;
  logic mode_aid;

  assign mode_carr3  = mode[MODE_CARR3];
  assign mode_dll2   = mode[MODE_DLL2];
  assign mode_dllpow = mode[MODE_DLLPOW];
  assign mode_aid    = mode[MODE_AID];

  // ---------------------------------------------------------------------------
  // Accumulator
  // ---------------------------------------------------------------------------
  logic                    op_go;
  logic                    op_load;
  logic                    op_negate;
  logic signed [SUM_W-1:0] op_value;
  logic                    op_valid_q;
  logic                    op_load_q;
  logic                    op_carry_q;
  logic signed [SUM_W-1:0] op_q;

  // a negated operand is inverted here and gets its carry in the adder
  always_ff @(posedge clk) begin
    op_valid_q <= op_go;
    if (op_go) begin
      op_load_q  <= op_load;
      op_carry_q <= op_negate;
      op_q       <= op_negate ? ~op_value : op_value;
    end
  end

  wb_loop_sum #(
      .SUM_W(SUM_W)
  ) u_sum (
      .clk     (clk),
      .valid   (op_valid_q),
      .load    (op_load_q),
      .operand (op_q),
      .carry_in(op_carry_q),
      .sum     (sum)
  );

  // ---------------------------------------------------------------------------
  // Clamps
  // ---------------------------------------------------------------------------
  logic                           fits_48;
  logic                           fits_32;
  logic signed [  LOOP_INT_W-1:0] sum_48;
  logic signed [LOOP_ACCEL_W-1:0] sum_32;
  logic signed [      FRAC_W-1:0] code_floor;

  assign fits_48    = (sum[SUM_W-1:LOOP_INT_W-1] == '0) || (sum[SUM_W-1:LOOP_INT_W-1] == '1);
  assign fits_32    = (sum[SUM_W-1:LOOP_ACCEL_W-1] == '0) || (sum[SUM_W-1:LOOP_ACCEL_W-1] == '1);
  assign sum_48     = fits_48 ? sum[LOOP_INT_W-1:0] : (sum[SUM_W-1] ? INT_MIN : INT_MAX);
  assign sum_32     = fits_32 ? sum[LOOP_ACCEL_W-1:0] : (sum[SUM_W-1] ? ACCEL_MIN : ACCEL_MAX);
  assign code_floor = sum_48[LOOP_INT_W-1:LOOP_INT_W-FRAC_W];

  // ---------------------------------------------------------------------------
  // Fields
  // ---------------------------------------------------------------------------
  logic signed [  LOOP_INT_W-1:0] freq_q;
  logic signed [LOOP_ACCEL_W-1:0] accel_q;
  logic signed [  LOOP_INT_W-1:0] code_q;
  logic        [  LOOP_SAT_W-1:0] sat_q;
  logic        [      FREQ_W-1:0] carr_word_q;
  logic        [      FRAC_W-1:0] code_word_q;
  logic signed [  LOOP_INT_W-1:0] freq_next;

  // a shadow carrier word replaces the filtered frequency
  assign freq_next = carr_applied ? {carr_word_q, {LOOP_COEF_W{1'b0}}} : sum_48;

  always_ff @(posedge clk) begin
    if (rate_load) begin
      carr_word_q <= carr_word_in;
      code_word_q <= code_word_in;
    end
    if (loop_load) begin
      freq_q  <= int_freq_in;
      accel_q <= int_accel_in;
      code_q  <= int_code_in;
      sat_q   <= sat_in;
    end

    // carrier
    if (at(SAT_ACCEL_STEP) && mode_carr3) begin
      accel_q <= sum_32;
      if (!fits_32) sat_q[SAT_ACCEL] <= 1'b1;
    end
    if (at(SAT_FREQ_STEP)) begin
      freq_q <= freq_next;
      if (!carr_applied && !fits_48) sat_q[SAT_FREQ] <= 1'b1;
    end
    if (at(SAT_CARR_STEP) && !carr_applied) begin
      carr_word_q <= sum_48[LOOP_INT_W-1:LOOP_INT_W-FREQ_W];
      if (!fits_48) sat_q[SAT_FREQ] <= 1'b1;
    end

    // code
    if (at(SAT_CODE_STEP) && !code_applied && mode_dll2) begin
      code_q <= sum_48;
      if (!fits_48) sat_q[SAT_CODE] <= 1'b1;
    end
    if (at(SAT_OUT_STEP)) begin
      if (!fits_48) sat_q[SAT_CODE] <= 1'b1;
      if (code_applied) code_q <= sum_48;
      else if (code_floor < 0) code_word_q <= '0;
      else if (code_floor > $signed(CODE_RATE_MAX)) code_word_q <= CODE_RATE_MAX;
      else code_word_q <= code_floor;
    end
  end

  assign int_freq  = freq_q;
  assign int_accel = accel_q;
  assign int_code  = code_q;
  assign sat       = sat_q;
  assign carr_word = carr_word_q;
  assign code_word = code_word_q;

  // ---------------------------------------------------------------------------
  // Aiding difference
  // ---------------------------------------------------------------------------
  // The new carrier word minus the IF word, low half first, so each half
  // feeds the multiplier straight from a 16-bit subtractor.
  localparam int HALF_W = LOOP_COEF_W;

  logic [FREQ_W-1:0] if_band;
  logic [  HALF_W:0] diff_low;
  logic [HALF_W-1:0] diff_high;
  logic              borrow_q;

  assign if_band   = if_word[(NUM_BANDS>1)?int'(band) : 0];
  assign diff_low  = {1'b0, carr_word_q[HALF_W-1:0]} - {1'b0, if_band[HALF_W-1:0]};
  assign diff_high = carr_word_q[FREQ_W-1:HALF_W] - if_band[FREQ_W-1:HALF_W] - HALF_W'(borrow_q);
  assign aid_half  = aid_high ? diff_high : diff_low[HALF_W-1:0];

  always_ff @(posedge clk) begin
    if (at(MUL_AID_LO)) borrow_q <= diff_low[HALF_W];
  end

  // ---------------------------------------------------------------------------
  // Operands
  // ---------------------------------------------------------------------------
  // Each operand is chosen one step before it enters the adder. Products
  // enter MUL_TO_OP steps after their issue, gains shifted and clamped.
  localparam logic [STEP_W-1:0] SEL_FLL = FLL_MUL + MUL_TO_GAIN;
  localparam logic [STEP_W-1:0] SEL_DLL = POW_MUL + MUL_TO_GAIN;

  logic signed [SUM_W-1:0] product_wide;
  logic signed [SUM_W-1:0] gain_wide;
  logic signed [SUM_W-1:0] dll_e;
  logic signed [SUM_W-1:0] dll_l;
  logic signed [SUM_W-1:0] code_shadow;
  logic signed [SUM_W-1:0] aid;

  assign product_wide = SUM_W'(product);
  assign gain_wide    = SUM_W'(gain);
  assign dll_e        = mode_dllpow ? product_wide : SUM_W'(mag_e);
  assign dll_l        = mode_dllpow ? product_wide : SUM_W'(mag_l);
  assign code_shadow  = SUM_W'({code_word_q, {LOOP_COEF_W{1'b0}}});
  assign aid          = mode_aid ? gain_wide : '0;

  always_comb begin
    op_go     = 1'b0;
    op_load   = 1'b0;
    op_negate = 1'b0;
    op_value  = gain_wide;
    if (busy) begin
      unique case (step)
        // FLL cross and dot products
        SEL_FLL: begin
          op_go    = 1'b1;
          op_load  = 1'b1;
          op_value = product_wide;
        end
        SEL_FLL + STEP_W'(1): begin
          op_go     = 1'b1;
          op_negate = 1'b1;
          op_value  = product_wide;
        end
        SEL_FLL + STEP_W'(2): begin
          op_go    = 1'b1;
          op_load  = 1'b1;
          op_value = product_wide;
        end
        SEL_FLL + STEP_W'(3): begin
          op_go    = 1'b1;
          op_value = product_wide;
        end

        // DLL sum, difference and negated difference
        SEL_DLL: begin
          op_go    = 1'b1;
          op_load  = 1'b1;
          op_value = dll_e;
        end
        SEL_DLL + STEP_W'(1): begin
          op_go    = 1'b1;
          op_value = dll_l;
        end
        SEL_DLL + STEP_W'(2): begin
          op_go    = 1'b1;
          op_load  = 1'b1;
          op_value = dll_e;
        end
        SEL_DLL + STEP_W'(3): begin
          op_go     = 1'b1;
          op_negate = 1'b1;
          op_value  = dll_l;
        end
        SEL_DLL + STEP_W'(4): begin
          op_go    = 1'b1;
          op_load  = 1'b1;
          op_value = dll_l;
        end
        SEL_DLL + STEP_W'(5): begin
          op_go     = 1'b1;
          op_negate = 1'b1;
          op_value  = dll_e;
        end

        // carrier
        OP_ACCEL - STEP_W'(1): begin
          op_go    = 1'b1;
          op_load  = 1'b1;
          op_value = SUM_W'(accel_q);
        end
        MUL_P3 + MUL_TO_GAIN, MUL_F2 + MUL_TO_GAIN, MUL_P2 + MUL_TO_GAIN, MUL_F1 + MUL_TO_GAIN:
        op_go = 1'b1;
        OP_FREQ - STEP_W'(1): begin
          op_go    = 1'b1;
          op_load  = 1'b1;
          op_value = SUM_W'(freq_q);
        end
        OP_FREQ_ACCEL - STEP_W'(1): begin
          op_go    = 1'b1;
          op_value = mode_carr3 ? SUM_W'(accel_q) : '0;
        end
        MUL_P1 + MUL_TO_GAIN: begin
          op_go   = 1'b1;
          op_load = 1'b1;
        end
        OP_CARR - STEP_W'(1): begin
          op_go    = 1'b1;
          op_value = SUM_W'(freq_next);
        end

        // code and aiding
        OP_CODE - STEP_W'(1): begin
          op_go    = 1'b1;
          op_load  = 1'b1;
          op_value = SUM_W'(code_q);
        end
        MUL_D2 + MUL_TO_GAIN: op_go = 1'b1;
        MUL_AID_LO + MUL_TO_GAIN: begin
          op_go    = 1'b1;
          op_load  = 1'b1;
          op_value = product_wide;
        end
        MUL_AID_HI + MUL_TO_GAIN: begin
          op_go    = 1'b1;
          op_value = product_wide <<< LOOP_COEF_W;
        end
        OP_OUT - STEP_W'(1): begin
          op_go    = 1'b1;
          op_load  = 1'b1;
          op_value = code_applied ? code_shadow : SUM_W'(code_q);
        end
        MUL_D1 + MUL_TO_GAIN: begin
          op_go    = 1'b1;
          op_value = code_applied ? '0 : gain_wide;
        end
        OP_OUT_AID - STEP_W'(1): begin
          op_go     = 1'b1;
          op_negate = code_applied;
          op_value  = aid;
        end
        default:              ;
      endcase
    end
  end

endmodule
