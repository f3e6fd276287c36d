// =============================================================================
// wb_loop_filter.sv : carrier and code loop filters and new rows
// =============================================================================
module wb_loop_filter
  import wb_pkg::*;
  import wb_loop_pkg::*;
(
    input logic clk,

    // schedule
    input logic              busy,
    input logic [STEP_W-1:0] step,

    // update inputs, held from start to done
    input rate_row_t              rate,
    input loop_row_t              loop_in,
    input logic      [FREQ_W-1:0] if_word,
    input logic                   carr_applied,
    input logic                   code_applied,
    input logic      [ ACC_W-1:0] ip,
    input logic      [ ACC_W-1:0] qp,
    input logic      [ SEQ_W-1:0] seq,

    // discriminators
    input logic              side_peak,
    input logic [DISC_W-1:0] e_p,
    input logic [DISC_W-1:0] e_f,
    input logic [DISC_W-1:0] e_d,

    // shared multiplier
    input  logic signed [ PRODUCT_W-1:0] product,
    input  logic signed [    GAIN_W-1:0] gain,
    output logic signed [LOOP_INT_W-1:0] aid_product,
    output logic        [    FREQ_W-1:0] aid_diff,

    output rate_row_t rate_out,
    output loop_row_t loop_out
);

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------
  function automatic logic fits(logic [SUM_W-1:0] v, int width);
    logic all_zero;
    logic all_one;
    all_zero = 1'b1;
    all_one  = 1'b1;
    for (int i = 0; i < SUM_W; i++) begin
      if (i >= width - 1) begin
        all_zero &= !v[i];
        all_one &= v[i];
      end
    end
    return all_zero || all_one;
  endfunction

  function automatic logic [SUM_W-1:0] clamp(logic [SUM_W-1:0] v, int width);
    logic [SUM_W-1:0] limit;
    limit = (SUM_W'(1) << (width - 1)) - SUM_W'(1);
    if (fits(v, width)) return v;
    return v[SUM_W-1] ? ~limit : limit;
  endfunction

  function automatic logic at(logic [STEP_W-1:0] s);
    return busy && (step == s);
  endfunction

  logic mode_carr3;
  logic mode_dll2;
  logic mode_aid;

  assign mode_carr3 = loop_in.coef.mode[MODE_CARR3];
  assign mode_dll2  = loop_in.coef.mode[MODE_DLL2];
  assign mode_aid   = loop_in.coef.mode[MODE_AID];

  // ---------------------------------------------------------------------------
  // Adder
  // ---------------------------------------------------------------------------
  logic                    sum_go;
  logic signed [SUM_W-1:0] sum_a;
  logic signed [SUM_W-1:0] sum_b;
  logic signed [SUM_W-1:0] sum_c;
  logic signed [SUM_W-1:0] sum_d;
  logic                    sum_cin;
  logic signed [SUM_W-1:0] sum;

  wb_loop_sum #(
      .SUM_W(SUM_W)
  ) u_sum (
      .clk     (clk),
      .valid   (sum_go),
      .op_a    (sum_a),
      .op_b    (sum_b),
      .op_c    (sum_c),
      .op_d    (sum_d),
      .carry_in(sum_cin),
      .sum     (sum)
  );

  assign aid_product = sum[LOOP_INT_W-1:0];

  // ---------------------------------------------------------------------------
  // Gains
  // ---------------------------------------------------------------------------
  logic signed [GAIN_W-1:0] gain_p3_q;
  logic signed [GAIN_W-1:0] gain_p2_q;
  logic signed [GAIN_W-1:0] gain_p1_q;
  logic signed [GAIN_W-1:0] gain_f2_q;
  logic signed [GAIN_W-1:0] gain_f1_q;
  logic signed [GAIN_W-1:0] gain_d2_q;
  logic signed [GAIN_W-1:0] gain_d1_q;
  logic signed [GAIN_W-1:0] aid_q;
  logic signed [PRODUCT_W-1:0] aid_lo_q;

  always_ff @(posedge clk) begin
    if (at(MUL_P3 + GAIN_DELAY)) gain_p3_q <= gain;
    if (at(MUL_P2 + GAIN_DELAY)) gain_p2_q <= gain;
    if (at(MUL_P1 + GAIN_DELAY)) gain_p1_q <= gain;
    if (at(MUL_F2 + GAIN_DELAY)) gain_f2_q <= gain;
    if (at(MUL_F1 + GAIN_DELAY)) gain_f1_q <= gain;
    if (at(SHIFT_AID + STEP_W'(1))) aid_q <= mode_aid ? gain : '0;
    if (at(MUL_D2 + GAIN_DELAY)) gain_d2_q <= gain;
    if (at(MUL_D1 + GAIN_DELAY)) gain_d1_q <= gain;
    if (at(MUL_AID_LO + PRODUCT_DELAY)) aid_lo_q <= product;
  end

  // ---------------------------------------------------------------------------
  // Filter sums
  // ---------------------------------------------------------------------------
  logic signed [LOOP_ACCEL_W-1:0] accel_q;
  logic signed [  LOOP_INT_W-1:0] freq_q;
  logic signed [  LOOP_INT_W-1:0] code_q;
  logic signed [  LOOP_INT_W-1:0] shadow_code_q;
  logic signed [      FRAC_W-1:0] code_floor_q;
  logic        [      FREQ_W-1:0] aid_diff_q;
  logic        [      FREQ_W-1:0] carr_word_q;
  logic        [      FRAC_W-1:0] code_word_q;
  logic        [  LOOP_SAT_W-1:0] sat_q;
  logic                           shadow_clamp_q;
  logic                           sum_fits_48;
  logic                           sum_fits_32;
  logic signed [  LOOP_INT_W-1:0] sum_48;
  logic signed [LOOP_ACCEL_W-1:0] sum_32;

  assign sum_fits_48 = fits(sum, LOOP_INT_W);
  assign sum_fits_32 = fits(sum, LOOP_ACCEL_W);
  assign sum_48      = LOOP_INT_W'(clamp(sum, LOOP_INT_W));
  assign sum_32      = LOOP_ACCEL_W'(clamp(sum, LOOP_ACCEL_W));

  always_comb begin
    sum_go  = 1'b0;
    sum_a   = '0;
    sum_b   = '0;
    sum_c   = '0;
    sum_d   = '0;
    sum_cin = 1'b0;
    if (busy) begin
      unique case (step)
        SUM_ACCEL: begin
          sum_go = 1'b1;
          sum_a  = SUM_W'($signed(loop_in.int_accel));
          sum_b  = SUM_W'(gain_p3_q);
          sum_c  = SUM_W'(gain_f2_q);
        end
        SUM_FREQ: begin
          sum_go = 1'b1;
          sum_a  = SUM_W'($signed(loop_in.int_freq));
          sum_b  = mode_carr3 ? SUM_W'(accel_q) : '0;
          sum_c  = SUM_W'(gain_p2_q);
          sum_d  = SUM_W'(gain_f1_q);
        end
        SUM_CARR: begin
          sum_go = 1'b1;
          sum_a  = SUM_W'(freq_q);
          sum_b  = SUM_W'(gain_p1_q);
        end
        SUM_AID: begin
          sum_go = 1'b1;
          sum_a  = SUM_W'(product) <<< LOOP_COEF_W;
          sum_b  = SUM_W'(aid_lo_q);
        end
        SUM_SHADOW: begin
          sum_go  = 1'b1;
          sum_a   = SUM_W'({rate.code_rate, {LOOP_COEF_W{1'b0}}});
          sum_b   = ~SUM_W'(aid_q);
          sum_cin = 1'b1;
        end
        SUM_CODE: begin
          sum_go = 1'b1;
          sum_a  = SUM_W'($signed(loop_in.int_code));
          sum_b  = SUM_W'(gain_d2_q);
        end
        SUM_OUT: begin
          sum_go = 1'b1;
          sum_a  = SUM_W'(code_q);
          sum_b  = SUM_W'(gain_d1_q);
          sum_c  = SUM_W'(aid_q);
        end
        default: ;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (at(RUN_ME)) sat_q <= loop_in.sat;

    // carrier
    if (at(SAT_ACCEL_STEP)) begin
      if (mode_carr3) begin
        accel_q <= sum_32;
        if (!sum_fits_32) sat_q[SAT_ACCEL] <= 1'b1;
      end else begin
        accel_q <= loop_in.int_accel;
      end
    end
    if (at(SAT_FREQ_STEP)) begin
      if (carr_applied) begin
        freq_q <= {rate.carr_freq, {LOOP_COEF_W{1'b0}}};
      end else begin
        freq_q <= sum_48;
        if (!sum_fits_48) sat_q[SAT_FREQ] <= 1'b1;
      end
    end
    if (at(SAT_CARR_STEP)) begin
      if (carr_applied) begin
        carr_word_q <= rate.carr_freq;
      end else begin
        carr_word_q <= sum_48[LOOP_INT_W-1:LOOP_INT_W-FREQ_W];
        if (!sum_fits_48) sat_q[SAT_FREQ] <= 1'b1;
      end
    end
    if (at(AID_DIFF)) aid_diff_q <= carr_word_q - if_word;

    // code
    if (at(SAT_SHADOW_STEP)) begin
      shadow_code_q  <= sum_48;
      shadow_clamp_q <= !sum_fits_48;
    end
    if (at(SAT_CODE_STEP)) begin
      if (code_applied) begin
        code_q <= shadow_code_q;
        if (shadow_clamp_q) sat_q[SAT_CODE] <= 1'b1;
      end else if (mode_dll2) begin
        code_q <= sum_48;
        if (!sum_fits_48) sat_q[SAT_CODE] <= 1'b1;
      end else begin
        code_q <= loop_in.int_code;
      end
    end
    if (at(SAT_OUT_STEP)) begin
      code_floor_q <= sum_48[LOOP_INT_W-1:LOOP_INT_W-FRAC_W];
      if (!code_applied && !sum_fits_48) sat_q[SAT_CODE] <= 1'b1;
    end
    if (at(CLAMP_STEP)) begin
      if (code_applied) code_word_q <= rate.code_rate;
      else if (code_floor_q < 0) code_word_q <= '0;
      else if (code_floor_q > $signed(CODE_RATE_MAX)) code_word_q <= CODE_RATE_MAX;
      else code_word_q <= code_floor_q;
    end
  end

  assign aid_diff = aid_diff_q;

  // ---------------------------------------------------------------------------
  // New rows
  // ---------------------------------------------------------------------------
  always_comb begin
    rate_out               = rate;
    rate_out.carr_freq     = carr_word_q;
    rate_out.code_rate     = code_word_q;

    loop_out               = loop_in;
    loop_out.int_freq      = freq_q;
    loop_out.int_accel     = accel_q;
    loop_out.int_code      = code_q;
    loop_out.prev_ip       = ip;
    loop_out.prev_qp       = qp;
    loop_out.prev_valid    = 1'b1;
    loop_out.sat           = sat_q;
    loop_out.out_seq       = seq;
    loop_out.out_valid     = 1'b1;
    loop_out.out_side_peak = side_peak;
    loop_out.out_disc_pll  = e_p;
    loop_out.out_disc_fll  = e_f;
    loop_out.out_disc_dll  = e_d;
    loop_out.out_carr_freq = carr_word_q;
    loop_out.out_code_rate = code_word_q;
  end

endmodule
