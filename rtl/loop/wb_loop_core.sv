// =============================================================================
// wb_loop_core.sv : discriminators and loop filters of one update
// =============================================================================
module wb_loop_core
  import wb_pkg::*;
  import wb_loop_pkg::*;
#(
    parameter  int NUM_ARMS   = 6,
    localparam int TRACK_ARMS = (NUM_ARMS == MAX_ARMS) ? NUM_ARMS - 1 : NUM_ARMS,
    localparam int TRACK_VALS = 2 * TRACK_ARMS
) (
    input logic clk,
    input logic rst_n,

    // inputs are held from start to done
    input logic                                  start,
    input rate_row_t                             rate,
    input loop_row_t                             loop_in,
    input logic      [TRACK_VALS-1:0][ACC_W-1:0] values,
    input logic      [     SEQ_W-1:0]            seq,
    input logic      [    FREQ_W-1:0]            if_word,
    input logic                                  carr_applied,
    input logic                                  code_applied,

    output logic      busy,
    output logic      done,
    output rate_row_t rate_out,
    output loop_row_t loop_out,

    // observed by the checker
    output logic cordic_start,
    output logic cordic_last
);

  localparam int FLL_DROP = 9;
  localparam int POWER_DROP = 10;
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

  function automatic logic [4:0] lead_zeros24(logic [ACC_W-1:0] v);
    logic [4:0] n;
    n = 5'd24;
    for (int i = 0; i < ACC_W; i++) if (v[i]) n = 5'(ACC_W - 1 - i);
    return n;
  endfunction

  function automatic logic [4:0] lead_zeros26(logic [CORDIC_W-1:0] v);
    logic [4:0] n;
    n = 5'd26;
    for (int i = 0; i < CORDIC_W; i++) if (v[i]) n = 5'(CORDIC_W - 1 - i);
    return n;
  endfunction

  function automatic logic [ACC_W:0] estimate(logic [ACC_W-1:0] i_abs, logic [ACC_W-1:0] q_abs);
    logic [ACC_W-1:0] hi;
    logic [ACC_W-1:0] lo;
    hi = (i_abs > q_abs) ? i_abs : q_abs;
    lo = (i_abs > q_abs) ? q_abs : i_abs;
    return (ACC_W + 1)'(hi) + (ACC_W + 1)'(lo >> 1);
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
  // Record arms
  // ---------------------------------------------------------------------------
  logic [ACC_W-1:0] ie;
  logic [ACC_W-1:0] qe;
  logic [ACC_W-1:0] ip;
  logic [ACC_W-1:0] qp;
  logic [ACC_W-1:0] il;
  logic [ACC_W-1:0] ql;

  assign ie = values[2*ARM_IDX_E];
  assign qe = values[2*ARM_IDX_E+1];
  assign ip = values[2*ARM_IDX_P];
  assign qp = values[2*ARM_IDX_P+1];
  assign il = values[2*ARM_IDX_L];
  assign ql = values[2*ARM_IDX_L+1];

  loop_param_t coef;
  logic        mode_pll4q;
  logic        mode_fll2q;
  logic        mode_dllpow;

  assign coef        = loop_in.coef;
  assign mode_pll4q  = coef.mode[MODE_PLL4Q];
  assign mode_fll2q  = coef.mode[MODE_FLL2Q];
  assign mode_dllpow = coef.mode[MODE_DLLPOW];

  // ---------------------------------------------------------------------------
  // Shared units
  // ---------------------------------------------------------------------------
  logic                           cordic_go;
  logic                           cordic_divide;
  logic                           cordic_four;
  logic signed [    CORDIC_W-1:0] cordic_x;
  logic signed [    CORDIC_W-1:0] cordic_y;
  logic        [       DIV_W-1:0] cordic_dividend;
  logic        [       DIV_W-1:0] cordic_divisor;
  logic signed [      DISC_W-1:0] cordic_angle;
  logic signed [    CORDIC_W-1:0] cordic_mag;
  logic        [      DISC_W-1:0] cordic_quotient;

  logic                           mul_go;
  logic        [ LOOP_COEF_W-1:0] mul_a;
  logic                           mul_a_signed;
  logic        [ LOOP_COEF_W-1:0] mul_b;
  logic                           mul_b_signed;
  logic signed [   PRODUCT_W-1:0] product;
  logic                           shift_wide;
  logic        [LOOP_SHIFT_W-1:0] shift;
  logic signed [      GAIN_W-1:0] gain;

  logic signed [  LOOP_INT_W-1:0] aid_product;
  logic        [      FREQ_W-1:0] aid_diff;

  wb_loop_cordic #(
      .CORDIC_W(CORDIC_W),
      .ANGLE_W (DISC_W),
      .DIV_W   (DIV_W)
  ) u_cordic (
      .clk          (clk),
      .rst_n        (rst_n),
      .start        (cordic_go),
      .divide       (cordic_divide),
      .four_quadrant(cordic_four),
      .x_in         (cordic_x),
      .y_in         (cordic_y),
      .dividend     (cordic_dividend),
      .divisor      (cordic_divisor),
      .last         (cordic_last),
      .angle        (cordic_angle),
      .magnitude    (cordic_mag),
      .quotient     (cordic_quotient)
  );

  wb_loop_mul #(
      .OP_W   (LOOP_COEF_W),
      .SHIFT_W(LOOP_SHIFT_W),
      .WIDE_W (LOOP_INT_W),
      .GAIN_W (GAIN_W)
  ) u_mul (
      .clk       (clk),
      .mul_valid (mul_go),
      .a         (mul_a),
      .a_signed  (mul_a_signed),
      .b         (mul_b),
      .b_signed  (mul_b_signed),
      .product   (product),
      .shift_wide(shift_wide),
      .wide_in   (aid_product),
      .shift     (shift),
      .gain      (gain)
  );

  assign cordic_start = cordic_go;

  // ---------------------------------------------------------------------------
  // Side peak
  // ---------------------------------------------------------------------------
  logic side_peak_q;

  if (TRACK_ARMS == 5) begin : g_side_peak
    logic [5:0][ACC_W-1:0] side_abs_q;
    logic [2:0][  ACC_W:0] side_est_q;

    always_ff @(posedge clk) begin
      if (at(0)) begin
        side_abs_q[0] <= abs24(values[2*ARM_VE]);
        side_abs_q[1] <= abs24(values[2*ARM_VE+1]);
        side_abs_q[2] <= abs24(values[2*ARM_P]);
        side_abs_q[3] <= abs24(values[2*ARM_P+1]);
        side_abs_q[4] <= abs24(values[2*ARM_VL]);
        side_abs_q[5] <= abs24(values[2*ARM_VL+1]);
      end
      if (at(1)) begin
        for (int k = 0; k < 3; k++) side_est_q[k] <= estimate(side_abs_q[2*k], side_abs_q[2*k+1]);
      end
      if (at(2)) side_peak_q <= (side_est_q[0] > side_est_q[1]) || (side_est_q[2] > side_est_q[1]);
    end
  end else begin : g_no_side_peak
    assign side_peak_q = 1'b0;
  end

  // ---------------------------------------------------------------------------
  // FLL inputs
  // ---------------------------------------------------------------------------
  logic        [          3:0][    ACC_W-1:0] fll_raw;
  logic        [          3:0][    ACC_W-1:0] fll_abs_q;
  logic        [          4:0]                fll_shift_q;
  logic        [          3:0][   NORM_W-1:0] fll_norm_q;
  logic signed [          3:0][PRODUCT_W-1:0] fll_prod_q;
  logic signed [ CORDIC_W-1:0]                fll_x_q;
  logic signed [ CORDIC_W-1:0]                fll_y_q;
  logic        [          4:0]                fll_lz;
  logic signed [PRODUCT_W-1:0]                fll_cross;
  logic signed [PRODUCT_W-1:0]                fll_dot;

  assign fll_raw[0] = loop_in.prev_ip;
  assign fll_raw[1] = loop_in.prev_qp;
  assign fll_raw[2] = ip;
  assign fll_raw[3] = qp;
  assign fll_lz     = lead_zeros24(fll_abs_q[0] | fll_abs_q[1] | fll_abs_q[2] | fll_abs_q[3]);
  assign fll_cross  = fll_prod_q[0] - fll_prod_q[1];
  assign fll_dot    = fll_prod_q[2] + fll_prod_q[3];

  always_ff @(posedge clk) begin
    if (at(FLL_ABS)) begin
      for (int k = 0; k < 4; k++) fll_abs_q[k] <= abs24(fll_raw[k]);
    end
    if (at(FLL_LZ)) fll_shift_q <= (fll_lz == '0) ? '0 : fll_lz - 5'd1;
    if (at(FLL_NORM)) begin
      for (int k = 0; k < 4; k++) begin
        fll_norm_q[k] <= NORM_W'((fll_raw[k] << fll_shift_q) >> (ACC_W - NORM_W));
      end
    end
    for (int k = 0; k < 4; k++) begin
      if (at(FLL_MUL0 + STEP_W'(k) + PRODUCT_DELAY)) fll_prod_q[k] <= product;
    end
    if (at(FLL_CROSS)) begin
      fll_x_q <= CORDIC_W'(fll_dot >>> FLL_DROP);
      fll_y_q <= CORDIC_W'(fll_cross >>> FLL_DROP);
    end
  end

  // ---------------------------------------------------------------------------
  // DLL inputs
  // ---------------------------------------------------------------------------
  logic [CORDIC_W-1:0] mag_e_q;
  logic [CORDIC_W-1:0] mag_l_q;
  logic [         4:0] pow_shift_q;
  logic [  NORM_W-1:0] pow_a_q;
  logic [  NORM_W-1:0] pow_b_q;
  logic [2*NORM_W-1:0] pow_a_sq_q;
  logic [   DIV_W-1:0] env_up_q;
  logic [   DIV_W-1:0] env_down_q;
  logic [   DIV_W-1:0] env_sum_q;
  logic [   DIV_W-1:0] pow_up_q;
  logic [   DIV_W-1:0] pow_down_q;
  logic [   DIV_W-1:0] pow_sum_q;
  logic [   DIV_W-1:0] pow_a_sq;
  logic [   DIV_W-1:0] pow_b_sq;

  assign pow_a_sq = DIV_W'(pow_a_sq_q);
  assign pow_b_sq = DIV_W'(product[2*NORM_W-1:0]);

  always_ff @(posedge clk) begin
    if (at(RUN_ML)) mag_e_q <= cordic_mag;
    if (at(RUN_PLL)) mag_l_q <= cordic_mag;
    if (at(POW_LZ)) begin
      pow_shift_q <= lead_zeros26(mag_e_q | mag_l_q);
      env_up_q    <= DIV_W'(mag_e_q) - DIV_W'(mag_l_q);
      env_down_q  <= DIV_W'(mag_l_q) - DIV_W'(mag_e_q);
      env_sum_q   <= DIV_W'(mag_e_q) + DIV_W'(mag_l_q);
    end
    if (at(POW_NORM)) begin
      pow_a_q <= NORM_W'((mag_e_q << pow_shift_q) >> POWER_DROP);
      pow_b_q <= NORM_W'((mag_l_q << pow_shift_q) >> POWER_DROP);
    end
    if (at(POW_MUL_A + PRODUCT_DELAY)) pow_a_sq_q <= product[2*NORM_W-1:0];
    if (at(POW_SUM)) begin
      pow_up_q   <= pow_a_sq - pow_b_sq;
      pow_down_q <= pow_b_sq - pow_a_sq;
      pow_sum_q  <= pow_a_sq + pow_b_sq;
    end
  end

  // ---------------------------------------------------------------------------
  // Discriminators
  // ---------------------------------------------------------------------------
  logic [DISC_W-1:0] e_p_q;
  logic [DISC_W-1:0] e_f_q;
  logic [DISC_W-1:0] e_d_q;
  logic              dll_negative_q;
  logic              dll_zero_q;
  logic [DISC_W-1:0] dll_limited;

  assign dll_limited = cordic_quotient[DISC_W-1] ? QUOTIENT_MAX : cordic_quotient;

  always_ff @(posedge clk) begin
    if (at(RUN_FLL)) e_p_q <= cordic_angle;
    if (at(RUN_DIV)) begin
      e_f_q          <= loop_in.prev_valid ? cordic_angle : '0;
      dll_negative_q <= mode_dllpow ? pow_up_q[DIV_W-1] : env_up_q[DIV_W-1];
      dll_zero_q     <= mode_dllpow ? (pow_sum_q == '0) : (env_sum_q == '0);
    end
    if (at(RUN_END)) begin
      if (dll_zero_q) e_d_q <= '0;
      else e_d_q <= dll_negative_q ? -dll_limited : dll_limited;
    end
  end

  // ---------------------------------------------------------------------------
  // CORDIC runs
  // ---------------------------------------------------------------------------
  always_comb begin
    cordic_go       = 1'b0;
    cordic_divide   = 1'b0;
    cordic_four     = 1'b1;
    cordic_x        = CORDIC_W'($signed(ie));
    cordic_y        = CORDIC_W'($signed(qe));
    cordic_dividend = '0;
    cordic_divisor  = '0;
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
        RUN_DIV: begin
          cordic_go      = 1'b1;
          cordic_divide  = 1'b1;
          cordic_divisor = mode_dllpow ? pow_sum_q : env_sum_q;
          if (mode_dllpow) cordic_dividend = pow_up_q[DIV_W-1] ? pow_down_q : pow_up_q;
          else cordic_dividend = env_up_q[DIV_W-1] ? env_down_q : env_up_q;
        end
        default: ;
      endcase
    end
  end

  // ---------------------------------------------------------------------------
  // Multiplier issue
  // ---------------------------------------------------------------------------
  always_comb begin
    mul_go       = 1'b0;
    mul_a        = '0;
    mul_a_signed = 1'b1;
    mul_b        = '0;
    mul_b_signed = 1'b1;
    if (busy_q) begin
      unique case (step_q)
        FLL_MUL0: begin
          mul_go = 1'b1;
          mul_a  = fll_norm_q[0];
          mul_b  = fll_norm_q[3];
        end
        FLL_MUL0 + STEP_W'(1): begin
          mul_go = 1'b1;
          mul_a  = fll_norm_q[1];
          mul_b  = fll_norm_q[2];
        end
        FLL_MUL0 + STEP_W'(2): begin
          mul_go = 1'b1;
          mul_a  = fll_norm_q[0];
          mul_b  = fll_norm_q[2];
        end
        FLL_MUL3: begin
          mul_go = 1'b1;
          mul_a  = fll_norm_q[1];
          mul_b  = fll_norm_q[3];
        end
        POW_MUL_A: begin
          mul_go       = 1'b1;
          mul_a        = pow_a_q;
          mul_b        = pow_a_q;
          mul_a_signed = 1'b0;
          mul_b_signed = 1'b0;
        end
        POW_MUL_B: begin
          mul_go       = 1'b1;
          mul_a        = pow_b_q;
          mul_b        = pow_b_q;
          mul_a_signed = 1'b0;
          mul_b_signed = 1'b0;
        end
        MUL_P3: begin
          mul_go = 1'b1;
          mul_a  = coef.pll_k3;
          mul_b  = e_p_q;
        end
        MUL_P2: begin
          mul_go = 1'b1;
          mul_a  = coef.pll_k2;
          mul_b  = e_p_q;
        end
        MUL_P1: begin
          mul_go = 1'b1;
          mul_a  = coef.pll_k1;
          mul_b  = e_p_q;
        end
        MUL_F2: begin
          mul_go = 1'b1;
          mul_a  = coef.fll_k2;
          mul_b  = e_f_q;
        end
        MUL_F1: begin
          mul_go = 1'b1;
          mul_a  = coef.fll_k1;
          mul_b  = e_f_q;
        end
        MUL_AID_LO: begin
          mul_go       = 1'b1;
          mul_a        = coef.aid_k;
          mul_b        = aid_diff[LOOP_COEF_W-1:0];
          mul_b_signed = 1'b0;
        end
        MUL_AID_HI: begin
          mul_go = 1'b1;
          mul_a  = coef.aid_k;
          mul_b  = aid_diff[FREQ_W-1:LOOP_COEF_W];
        end
        MUL_D2: begin
          mul_go = 1'b1;
          mul_a  = coef.dll_k2;
          mul_b  = e_d_q;
        end
        MUL_D1: begin
          mul_go = 1'b1;
          mul_a  = coef.dll_k1;
          mul_b  = e_d_q;
        end
        default: ;
      endcase
    end
  end

  // shift of the gain stage, two steps after each issue
  always_comb begin
    shift_wide = 1'b0;
    shift      = '0;
    unique case (step_q)
      MUL_P3 + GAIN_DELAY - STEP_W'(1): shift = coef.pll_s3;
      MUL_P2 + GAIN_DELAY - STEP_W'(1): shift = coef.pll_s2;
      MUL_P1 + GAIN_DELAY - STEP_W'(1): shift = coef.pll_s1;
      MUL_F2 + GAIN_DELAY - STEP_W'(1): shift = coef.fll_s2;
      MUL_F1 + GAIN_DELAY - STEP_W'(1): shift = coef.fll_s1;
      SHIFT_AID: begin
        shift_wide = 1'b1;
        shift      = coef.aid_s;
      end
      MUL_D2 + GAIN_DELAY - STEP_W'(1): shift = coef.dll_s2;
      MUL_D1 + GAIN_DELAY - STEP_W'(1): shift = coef.dll_s1;
      default:                          ;
    endcase
  end

  // ---------------------------------------------------------------------------
  // Loop filters
  // ---------------------------------------------------------------------------
  wb_loop_filter u_filter (
      .clk         (clk),
      .busy        (busy_q),
      .step        (step_q),
      .rate        (rate),
      .loop_in     (loop_in),
      .if_word     (if_word),
      .carr_applied(carr_applied),
      .code_applied(code_applied),
      .ip          (ip),
      .qp          (qp),
      .seq         (seq),
      .side_peak   (side_peak_q),
      .e_p         (e_p_q),
      .e_f         (e_f_q),
      .e_d         (e_d_q),
      .product     (product),
      .gain        (gain),
      .aid_product (aid_product),
      .aid_diff    (aid_diff),
      .rate_out    (rate_out),
      .loop_out    (loop_out)
  );

endmodule
