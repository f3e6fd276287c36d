// =============================================================================
// wb_loop_core.sv : discriminators and loop filters of one update
// =============================================================================
module wb_loop_core
  import wb_pkg::*;
  import wb_loop_pkg::*;
#(
    parameter  int NUM_ARMS   = 6,
    parameter  int NUM_BANDS  = 2,
    localparam int TRACK_ARMS = (NUM_ARMS == MAX_ARMS) ? NUM_ARMS - 1 : NUM_ARMS,
    localparam int TRACK_VALS = 2 * TRACK_ARMS
) (
    input logic clk,
    input logic rst_n,

    // rows and record of the request, loaded before start
    input logic                                  rate_load,
    input rate_row_t                             rate_in,
    input logic                                  loop_load,
    // the previous loop output fields are not read
    /* verilator lint_off UNUSEDSIGNAL */
    input loop_row_t                             loop_in,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                                  record_load,
    input logic      [TRACK_VALS-1:0][ACC_W-1:0] values_in,
    input logic      [     SEQ_W-1:0]            seq_in,

    input logic [NUM_BANDS-1:0][FREQ_W-1:0] if_word,

    // held from start to done
    input logic start,
    input logic carr_applied,
    input logic code_applied,

    output logic      hw_mode,
    output logic      busy,
    output logic      done,
    output rate_row_t rate_out,
    output loop_row_t loop_out,

    // observed by the checker
    output logic cordic_start,
    output logic cordic_last
);

  localparam int FLL_DROP = 9;
  localparam int NORM_IN_W = CORDIC_W;
  localparam logic [DISC_W-1:0] QUOTIENT_MAX = 16'h7FFF;

  // record positions of the arms
  localparam int ARM_IDX_E = (TRACK_ARMS == 5) ? 1 : 0;
  localparam int ARM_IDX_P = ARM_IDX_E + 1;
  localparam int ARM_IDX_L = ARM_IDX_E + 2;

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------
  function automatic logic [ACC_W-1:0] abs24(logic [ACC_W-1:0] v);
    return v[ACC_W-1] ? -v : v;
  endfunction

  function automatic logic [4:0] lead_zeros(logic [NORM_IN_W-1:0] v);
    logic [4:0] n;
    n = 5'(NORM_IN_W);
    for (int i = 0; i < NORM_IN_W; i++) if (v[i]) n = 5'(NORM_IN_W - 1 - i);
    return n;
  endfunction

  // ---------------------------------------------------------------------------
  // Step counter
  // ---------------------------------------------------------------------------
  logic              busy_q;
  logic [STEP_W-1:0] step_q;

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
        if (step_q == LAST_STEP) busy_q <= 1'b0;
      end
    end
  end

  function automatic logic at(logic [STEP_W-1:0] s);
    return busy_q && (step_q == s);
  endfunction

  assign busy = busy_q;
  assign done = at(LAST_STEP);

  // ---------------------------------------------------------------------------
  // Rows and record
  // ---------------------------------------------------------------------------
  // The filter keeps the integrators, words and sticky bits it updates, the
  // core keeps the parameters, the previous prompt and the record.
  loop_param_t                             coef_q;
  logic                                    band_q;
  logic                                    prev_valid_q;
  logic        [           1:0][ACC_W-1:0] prev_q;
  logic        [TRACK_VALS-1:0][ACC_W-1:0] values_q;
  logic        [     SEQ_W-1:0]            seq_q;

  always_ff @(posedge clk) begin
    if (rate_load) band_q <= rate_in.band;
    if (loop_load) begin
      coef_q       <= loop_in.coef;
      prev_valid_q <= loop_in.prev_valid;
      prev_q[0]    <= loop_in.prev_ip;
      prev_q[1]    <= loop_in.prev_qp;
    end
    if (record_load) begin
      values_q <= values_in;
      seq_q    <= seq_in;
    end
  end

  logic mode_pll4q;
  logic mode_fll2q;
  logic mode_dllpow;

  assign hw_mode     = coef_q.mode[MODE_HW];
  assign mode_pll4q  = coef_q.mode[MODE_PLL4Q];
  assign mode_fll2q  = coef_q.mode[MODE_FLL2Q];
  assign mode_dllpow = coef_q.mode[MODE_DLLPOW];

  logic [ACC_W-1:0] ie;
  logic [ACC_W-1:0] qe;
  logic [ACC_W-1:0] ip;
  logic [ACC_W-1:0] qp;
  logic [ACC_W-1:0] il;
  logic [ACC_W-1:0] ql;

  assign ie = values_q[2*ARM_IDX_E];
  assign qe = values_q[2*ARM_IDX_E+1];
  assign ip = values_q[2*ARM_IDX_P];
  assign qp = values_q[2*ARM_IDX_P+1];
  assign il = values_q[2*ARM_IDX_L];
  assign ql = values_q[2*ARM_IDX_L+1];

  // ---------------------------------------------------------------------------
  // Shared units
  // ---------------------------------------------------------------------------
  logic                           cordic_go;
  logic                           cordic_four;
  logic signed [    CORDIC_W-1:0] cordic_x;
  logic signed [    CORDIC_W-1:0] cordic_y;
  logic signed [      DISC_W-1:0] cordic_angle;
  logic signed [    CORDIC_W-1:0] cordic_mag;
  logic                           divisor_load;
  logic                           dividend_load;
  logic                           divide_start;
  logic        [   DIVISOR_W-1:0] dividend;
  logic        [      DISC_W-1:0] quotient;

  logic                           mul_go;
  logic        [ LOOP_COEF_W-1:0] mul_a;
  logic                           mul_a_signed;
  logic        [ LOOP_COEF_W-1:0] mul_b;
  logic                           mul_b_signed;
  logic signed [   PRODUCT_W-1:0] product;
  logic                           shift_wide;
  logic        [LOOP_SHIFT_W-1:0] shift;
  logic signed [      GAIN_W-1:0] gain;

  logic signed [       SUM_W-1:0] sum;
  logic        [ LOOP_COEF_W-1:0] aid_half;
  logic                           aid_high;

  // checker port only
  /* verilator lint_off PINCONNECTEMPTY */
  wb_loop_cordic #(
      .CORDIC_W (CORDIC_W),
      .ANGLE_W  (DISC_W),
      .DIVISOR_W(DIVISOR_W)
  ) u_cordic (
      .clk          (clk),
      .rst_n        (rst_n),
      .start        (cordic_go),
      .four_quadrant(cordic_four),
      .x_in         (cordic_x),
      .y_in         (cordic_y),
      .busy         (),
      .last         (cordic_last),
      .angle        (cordic_angle),
      .magnitude    (cordic_mag),
      .divisor_load (divisor_load),
      .divisor_in   (sum[DIVISOR_W-1:0]),
      .dividend_load(dividend_load),
      .dividend_in  (dividend),
      .divide_start (divide_start),
      .quotient     (quotient)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  wb_loop_mul #(
      .OP_W   (LOOP_COEF_W),
      .SHIFT_W(LOOP_SHIFT_W),
      .WIDE_W (LOOP_INT_W),
      .GAIN_W (GAIN_W),
      .PROD_W (PRODUCT_W)
  ) u_mul (
      .clk       (clk),
      .mul_valid (mul_go),
      .a         (mul_a),
      .a_signed  (mul_a_signed),
      .b         (mul_b),
      .b_signed  (mul_b_signed),
      .product   (product),
      .shift_wide(shift_wide),
      .wide_in   (sum[LOOP_INT_W-1:0]),
      .shift     (shift),
      .gain      (gain)
  );

  assign cordic_start = cordic_go;

  // ---------------------------------------------------------------------------
  // Absolute values
  // ---------------------------------------------------------------------------
  // One pair per step: prompt, previous prompt, then very early and very late
  // in the large build. The prompt and previous prompt feed the FLL scale, the
  // prompt and the very early and late arms the side-peak estimates.
  localparam int PAIRS = (TRACK_ARMS == 5) ? 4 : 2;

  logic [PAIRS-1:0][      1:0][ACC_W-1:0] pairs;
  logic [      1:0][ACC_W-1:0]            abs_q;
  logic [ACC_W-1:0]                       fll_or_q;

  assign pairs[0] = {qp, ip};
  assign pairs[1] = prev_q;
  if (TRACK_ARMS == 5) begin : g_side_pairs
    assign pairs[2] = {values_q[2*ARM_VE+1], values_q[2*ARM_VE]};
    assign pairs[3] = {values_q[2*ARM_VL+1], values_q[2*ARM_VL]};
  end

  always_ff @(posedge clk) begin
    for (int k = 0; k < PAIRS; k++) begin
      if (at(ABS_FIRST + STEP_W'(k))) begin
        abs_q[0] <= abs24(pairs[k][0]);
        abs_q[1] <= abs24(pairs[k][1]);
      end
    end
    if (at(FLL_OR_FIRST)) fll_or_q <= abs_q[0] | abs_q[1];
    if (at(FLL_OR_FIRST + STEP_W'(1))) fll_or_q <= fll_or_q | abs_q[0] | abs_q[1];
  end

  // ---------------------------------------------------------------------------
  // Side peak
  // ---------------------------------------------------------------------------
  logic side_peak_q;

  if (TRACK_ARMS == 5) begin : g_side_peak
    logic [ACC_W-1:0] high_q;
    logic [ACC_W-1:0] low_q;
    logic [  ACC_W:0] est_q;
    logic [  ACC_W:0] est_prompt_q;
    logic             swap;

    assign swap = abs_q[1] > abs_q[0];

    // the estimate of a pair is ready three steps after its absolute values
    always_ff @(posedge clk) begin
      high_q <= swap ? abs_q[1] : abs_q[0];
      low_q  <= swap ? abs_q[0] : abs_q[1];
      est_q  <= (ACC_W + 1)'(high_q) + (ACC_W + 1)'(low_q >> 1);
      if (at(EST_PROMPT)) est_prompt_q <= est_q;
      if (at(ABS_FIRST)) side_peak_q <= 1'b0;
      if ((at(SIDE_VE) || at(SIDE_VL)) && (est_q > est_prompt_q)) side_peak_q <= 1'b1;
    end
  end else begin : g_no_side_peak
    assign side_peak_q = 1'b0;
  end

  // ---------------------------------------------------------------------------
  // Normalization
  // ---------------------------------------------------------------------------
  // The FLL values sit two bits up in the 26-bit field of the power
  // magnitudes, so one leading-zero count and one pair of shifters serve
  // both. An all-zero FLL input gives a larger shift of zero values.
  logic [          4:0] norm_shift_q;
  logic [NORM_IN_W-1:0] norm_or;
  logic [          4:0] norm_zeros;
  logic [NORM_IN_W-1:0] norm_in_a;
  logic [NORM_IN_W-1:0] norm_in_b;
  logic [   NORM_W-1:0] norm_a;
  logic [   NORM_W-1:0] norm_b;
  logic [ CORDIC_W-1:0] mag_e_q;
  logic [ CORDIC_W-1:0] mag_l_q;
  logic                 fll_phase;

  assign fll_phase  = (step_q < RUN_ML);
  assign norm_or    = fll_phase ? {fll_or_q, 2'b00} : (mag_e_q | mag_l_q);
  assign norm_zeros = lead_zeros(norm_or);
  assign norm_a     = NORM_W'((norm_in_a << norm_shift_q) >> (NORM_IN_W - NORM_W));
  assign norm_b     = NORM_W'((norm_in_b << norm_shift_q) >> (NORM_IN_W - NORM_W));

  always_ff @(posedge clk) begin
    if (at(FLL_SHIFT)) norm_shift_q <= (norm_zeros == '0) ? '0 : norm_zeros - 5'd1;
    if (at(POW_SHIFT)) norm_shift_q <= norm_zeros;
    if (at(RUN_ML)) mag_e_q <= cordic_mag;
    if (at(RUN_PLL)) mag_l_q <= cordic_mag;
  end

  // ---------------------------------------------------------------------------
  // Discriminators
  // ---------------------------------------------------------------------------
  logic        [  DISC_W-1:0] e_p_q;
  logic        [  DISC_W-1:0] e_f_q;
  logic        [  DISC_W-1:0] e_d_q;
  logic signed [CORDIC_W-1:0] fll_x_q;
  logic signed [CORDIC_W-1:0] fll_y_q;
  logic                       dll_negative_q;
  logic                       dll_zero_q;
  logic        [  DISC_W-1:0] dll_limited;

  assign dll_limited   = quotient[DISC_W-1] ? QUOTIENT_MAX : quotient;

  // the magnitude difference comes first, its negation second
  assign divisor_load  = at(DLL_SUM);
  assign dividend_load = at(DLL_UP) || (at(DLL_DOWN) && dll_negative_q);
  assign divide_start  = at(DLL_DOWN);
  assign dividend      = sum[DIVISOR_W-1:0];

  always_ff @(posedge clk) begin
    if (at(FLL_CROSS)) fll_y_q <= CORDIC_W'(sum >>> FLL_DROP);
    if (at(FLL_DOT)) fll_x_q <= CORDIC_W'(sum >>> FLL_DROP);
    if (at(DLL_SUM)) dll_zero_q <= (sum == '0);
    if (at(DLL_UP)) dll_negative_q <= sum[SUM_W-1];
    if (at(RUN_FLL)) e_p_q <= cordic_angle;
    if (at(RUN_END)) e_f_q <= prev_valid_q ? cordic_angle : '0;
    if (at(DLL_QUOTIENT)) begin
      if (dll_zero_q) e_d_q <= '0;
      else e_d_q <= dll_negative_q ? -dll_limited : dll_limited;
    end
  end

  // ---------------------------------------------------------------------------
  // CORDIC runs
  // ---------------------------------------------------------------------------
  always_comb begin
    cordic_go   = 1'b0;
    cordic_four = 1'b1;
    cordic_x    = CORDIC_W'($signed(ie));
    cordic_y    = CORDIC_W'($signed(qe));
    if (busy_q) begin
      unique case (step_q)
        RUN_ME:  cordic_go = 1'b1;
        RUN_ML: begin
          cordic_go = 1'b1;
          cordic_x  = CORDIC_W'($signed(il));
          cordic_y  = CORDIC_W'($signed(ql));
        end
        RUN_PLL: begin
          cordic_go   = 1'b1;
          cordic_four = mode_pll4q;
          cordic_x    = CORDIC_W'($signed(ip));
          cordic_y    = CORDIC_W'($signed(qp));
        end
        RUN_FLL: begin
          cordic_go   = 1'b1;
          cordic_four = !mode_fll2q;
          cordic_x    = fll_x_q;
          cordic_y    = fll_y_q;
        end
        default: ;
      endcase
    end
  end

  // ---------------------------------------------------------------------------
  // Multiplier issue
  // ---------------------------------------------------------------------------
  // FLL products in the order of the cross and dot sums, then the DLL squares
  // in the order of the sum, difference and negated difference.
  always_comb begin
    norm_in_a = {prev_q[0], 2'b00};
    norm_in_b = {qp, 2'b00};
    unique case (step_q)
      FLL_MUL + STEP_W'(1): begin
        norm_in_a = {prev_q[1], 2'b00};
        norm_in_b = {ip, 2'b00};
      end
      FLL_MUL + STEP_W'(2): norm_in_b = {ip, 2'b00};
      FLL_MUL + STEP_W'(3): norm_in_a = {prev_q[1], 2'b00};
      POW_MUL, POW_MUL + STEP_W'(2), POW_MUL + STEP_W'(5): begin
        norm_in_a = mag_e_q;
        norm_in_b = mag_e_q;
      end
      POW_MUL + STEP_W'(1), POW_MUL + STEP_W'(3), POW_MUL + STEP_W'(4): begin
        norm_in_a = mag_l_q;
        norm_in_b = mag_l_q;
      end
      default: ;
    endcase
  end

  always_comb begin
    mul_go       = 1'b0;
    mul_a        = coef_q.pll_k1;
    mul_a_signed = 1'b1;
    mul_b        = e_p_q;
    mul_b_signed = 1'b1;
    if (busy_q) begin
      unique case (step_q)
        FLL_MUL, FLL_MUL + STEP_W'(1), FLL_MUL + STEP_W'(2), FLL_MUL + STEP_W'(3): begin
          mul_go = 1'b1;
          mul_a  = norm_a;
          mul_b  = norm_b;
        end
        POW_MUL, POW_MUL + STEP_W'(1), POW_MUL + STEP_W'(2), POW_MUL + STEP_W'(3),
            POW_MUL + STEP_W'(4), POW_MUL + STEP_W'(5): begin
          mul_go       = mode_dllpow;
          mul_a        = norm_a;
          mul_b        = norm_b;
          mul_a_signed = 1'b0;
          mul_b_signed = 1'b0;
        end
        MUL_F2: begin
          mul_go = 1'b1;
          mul_a  = coef_q.fll_k2;
          mul_b  = e_f_q;
        end
        MUL_P3: begin
          mul_go = 1'b1;
          mul_a  = coef_q.pll_k3;
        end
        MUL_F1: begin
          mul_go = 1'b1;
          mul_a  = coef_q.fll_k1;
          mul_b  = e_f_q;
        end
        MUL_P2: begin
          mul_go = 1'b1;
          mul_a  = coef_q.pll_k2;
        end
        MUL_P1:  mul_go = 1'b1;
        MUL_D2: begin
          mul_go = 1'b1;
          mul_a  = coef_q.dll_k2;
          mul_b  = e_d_q;
        end
        MUL_AID_LO: begin
          mul_go       = 1'b1;
          mul_a        = coef_q.aid_k;
          mul_b        = aid_half;
          mul_b_signed = 1'b0;
        end
        MUL_AID_HI: begin
          mul_go = 1'b1;
          mul_a  = coef_q.aid_k;
          mul_b  = aid_half;
        end
        MUL_D1: begin
          mul_go = 1'b1;
          mul_a  = coef_q.dll_k1;
          mul_b  = e_d_q;
        end
        default: ;
      endcase
    end
  end

  assign aid_high = at(MUL_AID_HI);

  // shift of the gain stage, three steps after each issue
  always_comb begin
    shift_wide = 1'b0;
    shift      = '0;
    unique case (step_q)
      MUL_F2 + MUL_TO_GAIN: shift = coef_q.fll_s2;
      MUL_P3 + MUL_TO_GAIN: shift = coef_q.pll_s3;
      MUL_F1 + MUL_TO_GAIN: shift = coef_q.fll_s1;
      MUL_P2 + MUL_TO_GAIN: shift = coef_q.pll_s2;
      MUL_P1 + MUL_TO_GAIN: shift = coef_q.pll_s1;
      MUL_D2 + MUL_TO_GAIN: shift = coef_q.dll_s2;
      MUL_D1 + MUL_TO_GAIN: shift = coef_q.dll_s1;
      AID_SUM_STEP: begin
        shift_wide = 1'b1;
        shift      = coef_q.aid_s;
      end
      default:              ;
    endcase
  end

  // ---------------------------------------------------------------------------
  // Loop filters
  // ---------------------------------------------------------------------------
  logic [  LOOP_INT_W-1:0] int_freq;
  logic [LOOP_ACCEL_W-1:0] int_accel;
  logic [  LOOP_INT_W-1:0] int_code;
  logic [  LOOP_SAT_W-1:0] sat;
  logic [      FREQ_W-1:0] carr_word;
  logic [      FRAC_W-1:0] code_word;

  wb_loop_filter #(
      .NUM_BANDS(NUM_BANDS)
  ) u_filter (
      .clk         (clk),
      .busy        (busy_q),
      .step        (step_q),
      .rate_load   (rate_load),
      .carr_word_in(rate_in.carr_freq),
      .code_word_in(rate_in.code_rate),
      .loop_load   (loop_load),
      .int_freq_in (loop_in.int_freq),
      .int_accel_in(loop_in.int_accel),
      .int_code_in (loop_in.int_code),
      .sat_in      (loop_in.sat),
      .mode        (coef_q.mode),
      .band        (band_q),
      .if_word     (if_word),
      .carr_applied(carr_applied),
      .code_applied(code_applied),
      .mag_e       (mag_e_q),
      .mag_l       (mag_l_q),
      .product     (product),
      .gain        (gain),
      .aid_high    (aid_high),
      .sum         (sum),
      .aid_half    (aid_half),
      .int_freq    (int_freq),
      .int_accel   (int_accel),
      .int_code    (int_code),
      .sat         (sat),
      .carr_word   (carr_word),
      .code_word   (code_word)
  );

  // ---------------------------------------------------------------------------
  // New rows
  // ---------------------------------------------------------------------------
  always_comb begin
    rate_out               = '0;
    rate_out.band          = band_e'(band_q);
    rate_out.carr_freq     = carr_word;
    rate_out.code_rate     = code_word;

    loop_out               = '0;
    loop_out.coef          = coef_q;
    loop_out.int_freq      = int_freq;
    loop_out.int_accel     = int_accel;
    loop_out.int_code      = int_code;
    loop_out.prev_ip       = ip;
    loop_out.prev_qp       = qp;
    loop_out.prev_valid    = 1'b1;
    loop_out.sat           = sat;
    loop_out.out_seq       = seq_q;
    loop_out.out_valid     = 1'b1;
    loop_out.out_side_peak = side_peak_q;
    loop_out.out_disc_pll  = e_p_q;
    loop_out.out_disc_fll  = e_f_q;
    loop_out.out_disc_dll  = e_d_q;
    loop_out.out_carr_freq = carr_word;
    loop_out.out_code_rate = code_word;
  end

endmodule
