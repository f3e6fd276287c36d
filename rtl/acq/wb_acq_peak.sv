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

  localparam int PART_W = 16;
  localparam int SUM_PARTS = SUM_W / PART_W;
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
  logic [      POW_W-1:0] peak_power_q;
  logic [      BIN_W-1:0] peak_bin_q;
  logic [      HYP_W-1:0] peak_hyp_q;
  logic [      POW_W-1:0] second_power_q;
  logic [      POW_W-1:0] peak_power_next;
  logic [      BIN_W-1:0] peak_bin_next;
  logic [      HYP_W-1:0] peak_hyp_next;
  logic [      POW_W-1:0] second_power_next;
  logic [      BIN_W-1:0] second_bin_next;
  logic [      HYP_W-1:0] second_hyp_next;
  logic [DELAY_POS_W-1:0] peak_pos;
  logic                   c1_valid;
  logic                   c1_final;
  logic [      HYP_W-1:0] c1_hyp;
  logic [      BIN_W-1:0] c1_bin;
  logic [      POW_W-1:0] c1_power;
  logic [DELAY_POS_W-1:0] c1_pos;
  logic                   c1_above_peak;
  logic                   c1_above_second;
  logic [     DIST_W-1:0] c1_dist_up;
  logic [     DIST_W-1:0] c1_dist_down;
  logic [        BIN_W:0] c1_bin_up;
  logic [        BIN_W:0] c1_bin_down;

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
    c1_above_peak   <= (c0_power > peak_power_q);
    c1_above_second <= (c0_power > second_power_q);
    c1_dist_up      <= DIST_W'(c0_pos) - DIST_W'(peak_pos);
    c1_dist_down    <= DIST_W'(peak_pos) - DIST_W'(c0_pos);
    c1_bin_up       <= {1'b0, c0_bin} - {1'b0, peak_bin_q};
    c1_bin_down     <= {1'b0, peak_bin_q} - {1'b0, c0_bin};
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

  always_comb begin
    peak_power_next   = peak_power_q;
    peak_bin_next     = peak_bin_q;
    peak_hyp_next     = peak_hyp_q;
    second_power_next = second_power_q;
    second_bin_next   = second_bin;
    second_hyp_next   = second_hyp;
    if (!rst_n || clear) begin
      peak_power_next   = '0;
      peak_bin_next     = '0;
      peak_hyp_next     = '0;
      second_power_next = '0;
      second_bin_next   = '0;
      second_hyp_next   = '0;
    end else if (c1_valid) begin
      if (c1_above_peak) begin
        if (!in_window) begin
          second_power_next = peak_power_q;
          second_bin_next   = peak_bin_q;
          second_hyp_next   = peak_hyp_q;
        end
        peak_power_next = c1_power;
        peak_bin_next   = c1_bin;
        peak_hyp_next   = c1_hyp;
      end else if (!in_window && c1_above_second) begin
        second_power_next = c1_power;
        second_bin_next   = c1_bin;
        second_hyp_next   = c1_hyp;
      end
    end
  end

  always_ff @(posedge clk) begin
    peak_power_q   <= peak_power_next;
    peak_bin_q     <= peak_bin_next;
    peak_hyp_q     <= peak_hyp_next;
    second_power_q <= second_power_next;
    second_bin     <= second_bin_next;
    second_hyp     <= second_hyp_next;
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear) peak_pos <= '0;
    else if (c1_valid && c1_above_peak) peak_pos <= c1_pos;
  end

  // ---------------------------------------------------------------------------
  // Result ports
  // ---------------------------------------------------------------------------
  // The peak and the second power feed the compares, so the ports take
  // copies of their own with the same next state.
  wb_port_reg #(
      .WIDTH     (POW_W),
      .HAS_ENABLE(1'b0)
  ) u_peak_power (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (1'b1),
      .d    (peak_power_next),
      .q    (peak_power)
  );

  wb_port_reg #(
      .WIDTH     (BIN_W),
      .HAS_ENABLE(1'b0)
  ) u_peak_bin (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (1'b1),
      .d    (peak_bin_next),
      .q    (peak_bin)
  );

  wb_port_reg #(
      .WIDTH     (HYP_W),
      .HAS_ENABLE(1'b0)
  ) u_peak_hyp (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (1'b1),
      .d    (peak_hyp_next),
      .q    (peak_hyp)
  );

  wb_port_reg #(
      .WIDTH     (POW_W),
      .HAS_ENABLE(1'b0)
  ) u_second_power (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (1'b1),
      .d    (second_power_next),
      .q    (second_power)
  );

  // ===========================================================================
  // Power sum in four 16-bit parts, one stage apart
  // ===========================================================================
  localparam int TOP_PART_W = POW_W - 2 * PART_W;

  logic [ SUM_PARTS-2:0] part_valid;
  logic [ SUM_PARTS-2:0] part_carry;
  logic [    PART_W-1:0] power_mid;
  logic [TOP_PART_W-1:0] power_top;
  logic [TOP_PART_W-1:0] power_top_late;
  logic [     SUM_W-1:0] sum_q;
  logic [     SUM_W-1:0] sum_next;
  logic [ SUM_PARTS-2:0] carry_next;

  always_ff @(posedge clk) begin
    power_mid      <= c0_power[2*PART_W-1:PART_W];
    power_top      <= c0_power[POW_W-1:2*PART_W];
    power_top_late <= power_top;
  end

  always_comb begin
    sum_next   = sum_q;
    carry_next = '0;
    if (!rst_n || clear) begin
      sum_next = '0;
    end else begin
      if (c0_valid) begin
        {carry_next[0], sum_next[0+:PART_W]} = {1'b0, sum_q[0+:PART_W]}
                                               + {1'b0, c0_power[PART_W-1:0]};
      end
      if (part_valid[0]) begin
        {carry_next[1], sum_next[PART_W+:PART_W]} = {1'b0, sum_q[PART_W+:PART_W]}
                                                    + {1'b0, power_mid} + (PART_W + 1)'(part_carry[0]);
      end
      if (part_valid[1]) begin
        {carry_next[2], sum_next[2*PART_W+:PART_W]} = {1'b0, sum_q[2*PART_W+:PART_W]}
                                                      + (PART_W + 1)'(power_top_late)
                                                      + (PART_W + 1)'(part_carry[1]);
      end
      if (part_valid[2]) begin
        sum_next[3*PART_W+:PART_W] = sum_q[3*PART_W+:PART_W] + PART_W'(part_carry[2]);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      part_valid <= '0;
    end else begin
      part_valid <= {part_valid[SUM_PARTS-3:0], c0_valid};
    end
  end

  always_ff @(posedge clk) begin
    sum_q      <= sum_next;
    part_carry <= carry_next;
  end

  wb_port_reg #(
      .WIDTH     (SUM_W),
      .HAS_ENABLE(1'b0)
  ) u_power_sum (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (1'b1),
      .d    (sum_next),
      .q    (power_sum)
  );

  // DONE waits for the last part of the sum
  logic [1:0] final_delay;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      final_delay <= '0;
      search_done <= 1'b0;
    end else begin
      final_delay <= {final_delay[0], c1_final};
      search_done <= final_delay[1];
    end
  end

endmodule
