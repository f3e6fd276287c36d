// =============================================================================
// wb_acq_peak.sv : peak, second peak and power sum
// =============================================================================
module wb_acq_peak
  import wb_pkg::*;
  import wb_acq_pkg::*;
(
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic                        clear,
    input  logic      [      HYP_W-1:0] hyp_count,
    input  logic      [   PERIOD_W-1:0] hyp_start,
    input  logic      [     STEP_W-1:0] hyp_step,
    input  logic      [   PERIOD_W-1:0] period,
    input  logic      [ WIN_CODE_W-1:0] win_code,
    input  logic      [ WIN_BINS_W-1:0] win_bins,
    input  logic                        cell_valid,
    input  logic      [      POW_W-1:0] cell_power,
    input  logic      [HYP_LOCAL_W-1:0] cell_hyp,
    input  pass_ctx_t                   cell_ctx,
    output logic      [      POW_W-1:0] peak_power,
    output logic      [      BIN_W-1:0] peak_bin,
    output logic      [      HYP_W-1:0] peak_hyp,
    output logic      [      POW_W-1:0] second_power,
    output logic      [      BIN_W-1:0] second_bin,
    output logic      [      HYP_W-1:0] second_hyp,
    output logic      [      SUM_W-1:0] power_sum,
    output logic                        search_done
);

  localparam int SUM_LO_W = 32;
  localparam int SUM_HI_W = SUM_W - SUM_LO_W;
  localparam int DIST_W = DELAY_POS_W + 1;

  // ===========================================================================
  // Window limits, constant through a search
  // ===========================================================================
  logic                   code_all;
  logic [DELAY_POS_W-1:0] far_limit;

  always_ff @(posedge clk) begin
    code_all  <= (win_code >= period);
    far_limit <= DELAY_POS_W'(period) - DELAY_POS_W'(win_code);
  end

  // ===========================================================================
  // C0: hypothesis index and code delay of the cell
  // ===========================================================================
  logic                   c0_valid;
  logic                   c0_final;
  logic [      HYP_W-1:0] c0_hyp;
  logic [      BIN_W-1:0] c0_bin;
  logic [      POW_W-1:0] c0_power;
  logic [DELAY_POS_W-1:0] c0_pos;
  logic [      HYP_W-1:0] hyp;
  logic                   in_range;

  assign hyp      = {cell_ctx.group, cell_hyp};
  assign in_range = (hyp < hyp_count);

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      c0_valid <= 1'b0;
      c0_final <= 1'b0;
    end else begin
      c0_valid <= cell_valid && in_range;
      c0_final <= cell_valid && cell_ctx.final_pass && (cell_hyp == '1);
    end
  end

  always_ff @(posedge clk) begin
    if (cell_valid) begin
      c0_hyp   <= hyp;
      c0_bin   <= cell_ctx.bin;
      c0_power <= cell_power;
      c0_pos   <= (hyp == '0) ? DELAY_POS_W'(hyp_start) : c0_pos + DELAY_POS_W'(hyp_step);
    end
  end

  // ===========================================================================
  // C1: compares against the peak and the second peak
  // ===========================================================================
  logic [   DELAY_POS_W-1:0] peak_pos;
  logic                      c1_valid;
  logic                      c1_final;
  logic [         HYP_W-1:0] c1_hyp;
  logic [         BIN_W-1:0] c1_bin;
  logic [         POW_W-1:0] c1_power;
  logic [   DELAY_POS_W-1:0] c1_pos;
  logic                      c1_above_peak;
  logic                      c1_above_second;
  logic [        DIST_W-1:0] c1_dist_up;
  logic [        DIST_W-1:0] c1_dist_down;
  logic [           BIN_W:0] c1_bin_up;
  logic [           BIN_W:0] c1_bin_down;
  logic                      sum_carry;
  logic [POW_W-SUM_LO_W-1:0] c1_power_hi;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      c1_valid <= 1'b0;
      c1_final <= 1'b0;
    end else begin
      c1_valid <= c0_valid;
      c1_final <= c0_final;
    end
  end

  always_ff @(posedge clk) begin
    c1_hyp          <= c0_hyp;
    c1_bin          <= c0_bin;
    c1_power        <= c0_power;
    c1_pos          <= c0_pos;
    c1_above_peak   <= (c0_power > peak_power);
    c1_above_second <= (c0_power > second_power);
    c1_dist_up      <= DIST_W'(c0_pos) - DIST_W'(peak_pos);
    c1_dist_down    <= DIST_W'(peak_pos) - DIST_W'(c0_pos);
    c1_bin_up       <= {1'b0, c0_bin} - {1'b0, peak_bin};
    c1_bin_down     <= {1'b0, peak_bin} - {1'b0, c0_bin};
  end

  // ===========================================================================
  // C2: window test and update
  // ===========================================================================
  logic [DIST_W-1:0] code_dist;
  logic [   BIN_W:0] bin_dist;
  logic              in_window;

  assign code_dist = c1_dist_up[DIST_W-1] ? c1_dist_down : c1_dist_up;
  assign bin_dist = c1_bin_up[BIN_W] ? c1_bin_down : c1_bin_up;
  assign in_window   = (code_all || (code_dist <= DIST_W'(win_code)) || (code_dist >= DIST_W'(far_limit)))
                    && (bin_dist <= (BIN_W + 1)'(win_bins));

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      peak_power   <= '0;
      peak_bin     <= '0;
      peak_hyp     <= '0;
      peak_pos     <= '0;
      second_power <= '0;
      second_bin   <= '0;
      second_hyp   <= '0;
    end else if (c1_valid) begin
      if (c1_above_peak) begin
        if (!in_window) begin
          second_power <= peak_power;
          second_bin   <= peak_bin;
          second_hyp   <= peak_hyp;
        end
        peak_power <= c1_power;
        peak_bin   <= c1_bin;
        peak_hyp   <= c1_hyp;
        peak_pos   <= c1_pos;
      end else if (!in_window && c1_above_second) begin
        second_power <= c1_power;
        second_bin   <= c1_bin;
        second_hyp   <= c1_hyp;
      end
    end
  end

  // ===========================================================================
  // Power sum, low word at C1 and high word at C2
  // ===========================================================================
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      power_sum   <= '0;
      sum_carry   <= 1'b0;
      c1_power_hi <= '0;
    end else begin
      sum_carry   <= 1'b0;
      c1_power_hi <= '0;
      if (c0_valid) begin
        {sum_carry, power_sum[SUM_LO_W-1:0]} <= {1'b0, power_sum[SUM_LO_W-1:0]} + {1'b0, c0_power[SUM_LO_W-1:0]};
        c1_power_hi <= c0_power[POW_W-1:SUM_LO_W];
      end
      if (c1_valid) begin
        power_sum[SUM_W-1:SUM_LO_W] <= power_sum[SUM_W-1:SUM_LO_W] + SUM_HI_W'(c1_power_hi)
                                       + SUM_HI_W'(sum_carry);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear) search_done <= 1'b0;
    else search_done <= c1_final;
  end

endmodule
