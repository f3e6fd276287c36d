// =============================================================================
// wb_carrier_nco.sv : carrier phase, sample phases and cycle count
// =============================================================================
module wb_carrier_nco
  import wb_pkg::*;
  import wb_engine_pkg::*;
(
    input logic               clk,
    input logic               rst_n,
          wb_setup_if.unit    setup,
          wb_issue_if.unit    issue,
          wb_phase_if.carrier phase_out,
          wb_latch_if.carrier latch,
          wb_final_if.carrier final_state
);

  localparam int LUT_W = 3;
  localparam int DELTA_W = 4;

  // ===========================================================================
  // B0: phase recurrence
  // ===========================================================================
  // The phase is kept as two halves and a carry into the high half that is
  // added at the next step, phase = ({high, low} + carry 2^16) mod 2^32, so
  // the recurrence is a 16-bit add. Every reader adds the carry in.
  localparam int HALF_W = 16;
  localparam int HIGH_W = PHASE_W - HALF_W;

  logic [ FREQ_W-1:0]              freq;
  logic [PHASE_W-1:0]              mult_three;
  logic [        7:5][PHASE_W-1:0] mult_odd;
  logic [        7:1][PHASE_W-1:0] mult;
  logic [PHASE_W-1:0]              step;
  logic [  LUT_W-1:0]              step_top;
  logic [DELTA_W-1:0]              delta_base;

  always_ff @(posedge clk) begin
    if (setup.load) begin
      freq       <= setup.rate.carr_freq;
      mult_three <= setup.carr_mult[3];
      mult_odd   <= setup.carr_mult[7:5];
      delta_base <= {setup.rate.carr_freq[FREQ_W-1], setup.rate.carr_freq[FREQ_W-1-:LUT_W]};
    end
  end

  // only the multiples that are not shifts of the frequency are kept
  assign mult[1]   = freq;
  assign mult[2]   = freq << 1;
  assign mult[3]   = mult_three;
  assign mult[4]   = freq << 2;
  assign mult[7:5] = mult_odd;
  assign step      = freq << 3;
  assign step_top  = freq[FREQ_W-1-:LUT_W];

  logic [ HALF_W-1:0] phase_low;
  logic [ HIGH_W-1:0] phase_high;
  logic               phase_carry;
  logic [   HALF_W:0] low_sum;
  logic [   HIGH_W:0] high_sum;
  logic               wrap_now;
  logic               wrap_next;
  logic [DELTA_W-1:0] delta;

  assign low_sum = {1'b0, phase_low} + {1'b0, step[HALF_W-1:0]};
  assign high_sum = {1'b0, phase_high} + {1'b0, step[PHASE_W-1:HALF_W]} + (HIGH_W + 1)'(phase_carry);

  // The halves with the carry exceed 2^32 only when the high half is all ones
  // and the carry is set. The cycle count then takes the wrap one step late,
  // so the count of a step is the high carry less the wrap before the step
  // plus the wrap after it, and the total stays exact at every block.
  assign wrap_now = phase_carry && (&phase_high);
  assign wrap_next = low_sum[HALF_W] && (&high_sum[HIGH_W-1:0]);
  assign delta = delta_base + DELTA_W'(high_sum[HIGH_W]) + DELTA_W'(wrap_next) - DELTA_W'(wrap_now);

  always_ff @(posedge clk) begin
    if (setup.load) begin
      phase_low   <= setup.dyn.carr_phase[HALF_W-1:0];
      phase_high  <= setup.dyn.carr_phase[PHASE_W-1:HALF_W];
      phase_carry <= 1'b0;
    end else if (issue.tok_block) begin
      phase_low   <= low_sum[HALF_W-1:0];
      phase_high  <= high_sum[HIGH_W-1:0];
      phase_carry <= low_sum[HALF_W];
    end
  end

  // ===========================================================================
  // B0: phase at the sample of m
  // ===========================================================================
  // The step s w of the measurement sample is 35 bits. Its low 32 bits are the
  // rate multiple k w of the visit. Its top bits come from the top three bits
  // of w: with w = h 2^29 + l, s w >> 29 is s h plus bits 31:29 of s l, and
  // those bits are bits 31:29 of the multiple less s h. The sums are worked
  // out in the prime cycle, from registers only.
  logic [SAMPLE_OFS_W-1:0] meas_sel;
  logic [     PHASE_W-1:0] meas_low;
  logic [     PHASE_W-1:0] meas_low_d;
  logic [     2*LUT_W-1:0] sel_wide;
  logic [     2*LUT_W-1:0] top_wide;
  logic [     2*LUT_W-1:0] high_prod;
  logic [       LUT_W-1:0] low_top;
  logic [     2*LUT_W-1:0] top_sum;
  logic [     DELTA_W-1:0] meas_top_d;
  logic [     DELTA_W-1:0] meas_top;
  logic [     DELTA_W-1:0] meas_top_up;
  logic [        HALF_W:0] meas_low_sum;
  // only the carries of the high sum are used
  // verilator lint_off UNUSEDSIGNAL
  logic [      HIGH_W+1:0] meas_high_sum;
  // verilator lint_on UNUSEDSIGNAL
  logic [             1:0] meas_high_carry;
  logic [     DELTA_W-1:0] meas_carry;

  always_ff @(posedge clk) begin
    if (setup.load) begin
      meas_sel <= latch.set_sample;
    end
  end

  always_comb begin
    meas_low_d = '0;
    for (int i = 1; i < BLOCK_SAMPLES; i++) begin
      if (meas_sel == SAMPLE_OFS_W'(i)) meas_low_d = mult[i];
    end
  end

  assign sel_wide   = {{LUT_W{1'b0}}, meas_sel};
  assign top_wide   = {{LUT_W{step_top[LUT_W-1]}}, step_top};
  assign high_prod  = $signed(sel_wide) * $signed(top_wide);
  assign low_top    = meas_low_d[PHASE_W-1-:LUT_W] - high_prod[LUT_W-1:0];
  assign top_sum    = high_prod + (2 * LUT_W)'(low_top);
  assign meas_top_d = {top_sum[2*LUT_W-1], top_sum[2*LUT_W-1:LUT_W]};

  always_ff @(posedge clk) begin
    if (issue.prime) begin
      meas_low    <= meas_low_d;
      meas_top    <= meas_top_d;
      meas_top_up <= meas_top_d + DELTA_W'(1);
    end
  end

  // Only the carry of the sum is taken here, less a wrap still held in the
  // halves. The sum itself is formed a stage later from registered halves.
  // With a held wrap the high half is all ones and the carry is set, so the
  // two carries of the halves can reach 2 and the count is one more, never
  // less, than the multiple's own.
  assign meas_low_sum = {1'b0, phase_low} + {1'b0, meas_low[HALF_W-1:0]};
  assign meas_high_sum = {2'b00, phase_high} + {2'b00, meas_low[PHASE_W-1:HALF_W]}
                         + (HIGH_W + 2)'(phase_carry) + (HIGH_W + 2)'(meas_low_sum[HALF_W]);
  assign meas_high_carry = meas_high_sum[HIGH_W+1:HIGH_W];

  assign meas_carry = (meas_high_carry[1] || (meas_high_carry[0] && !wrap_now)) ? meas_top_up
                                                                                 : meas_top;

  // ===========================================================================
  // B0 -> B1: table index of every sample
  // ===========================================================================
  logic                                b1_valid;
  logic                                b1_block;
  logic                                b1_first;
  logic [        TAG_W-1:0]            b1_tag;
  logic [      DELTA_W-1:0]            b1_delta;
  logic [BLOCK_SAMPLES-1:0][LUT_W-1:0] b1_phase;
  logic [BLOCK_SAMPLES-1:0][LUT_W-1:0] sample_top;
  logic [       HIGH_W-1:0]            b1_high;
  logic [         HALF_W:0]            b1_meas_low;
  logic                                b1_carry;
  logic [      DELTA_W-1:0]            b1_meas_carry;

  // only the top three bits of each sum index the table
  // verilator lint_off UNUSEDSIGNAL
  always_comb begin
    logic [PHASE_W-1:0] carry_in;
    logic [PHASE_W-1:0] sample_phase;
    carry_in      = PHASE_W'(phase_carry) << HALF_W;
    sample_phase  = {phase_high, phase_low} + carry_in;
    sample_top[0] = sample_phase[PHASE_W-1-:LUT_W];
    for (int i = 1; i < BLOCK_SAMPLES; i++) begin
      sample_phase  = {phase_high, phase_low} + mult[i] + carry_in;
      sample_top[i] = sample_phase[PHASE_W-1-:LUT_W];
    end
  end
  // verilator lint_on UNUSEDSIGNAL

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      b1_valid <= 1'b0;
    end else begin
      b1_valid <= issue.tok_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (issue.tok_valid) begin
      b1_block      <= issue.tok_block;
      b1_first      <= issue.tok_first;
      b1_tag        <= issue.tok_tag;
      b1_delta      <= delta;
      b1_phase      <= sample_top;
      b1_high       <= phase_high;
      b1_meas_low   <= meas_low_sum;
      b1_carry      <= phase_carry;
      b1_meas_carry <= meas_carry;
    end
  end

  assign phase_out.tok_valid = b1_valid;
  assign phase_out.phase     = b1_phase;

  // ===========================================================================
  // B1: cycle count, one block behind the phase
  // ===========================================================================
  logic [CYCLE_W-1:0] init_cycles [INIT_DEPTH];
  logic [CYCLE_W-1:0] cycles;
  logic [CYCLE_W-1:0] cycles_base;

  always_ff @(posedge clk) begin
    if (setup.load) begin
      init_cycles[setup.tag] <= setup.dyn.carr_cycles;
    end
  end

  assign cycles_base = b1_first ? init_cycles[b1_tag] : cycles;

  always_ff @(posedge clk) begin
    if (b1_valid) begin
      cycles <= cycles_base + (b1_block ? {{(CYCLE_W - DELTA_W) {b1_delta[DELTA_W-1]}}, b1_delta} : '0);
    end
  end

  logic [HIGH_W-1:0] b1_meas_high;

  assign b1_meas_high   = b1_high + meas_low[PHASE_W-1:HALF_W] + HIGH_W'(b1_carry)
                          + HIGH_W'(b1_meas_low[HALF_W]);
  assign latch.b1_phase = {b1_meas_high, b1_meas_low[HALF_W-1:0]};
  assign latch.b1_cycles = cycles_base
                           + {{(CYCLE_W - DELTA_W) {b1_meas_carry[DELTA_W-1]}}, b1_meas_carry};

  // ===========================================================================
  // Visit end
  // ===========================================================================
  // The final phase is added up from registers of the end cycle and is ready
  // two cycles after the end, because a load in the end cycle overwrites the
  // halves.
  logic [PHASE_W-1:0] end_halves;
  logic               end_carry;
  logic [PHASE_W-1:0] end_step;
  logic               end_block;
  logic [PHASE_W-1:0] end_phase;

  always_ff @(posedge clk) begin
    end_halves <= {phase_high, phase_low};
    end_carry  <= phase_carry;
    end_step   <= step;
    end_block  <= issue.tok_block;
    end_phase  <= end_halves + (end_block ? end_step : '0) + (PHASE_W'(end_carry) << HALF_W);
  end

  assign final_state.carr_phase  = end_phase;
  assign final_state.carr_cycles = cycles;

endmodule
