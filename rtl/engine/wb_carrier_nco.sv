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
  localparam int MEAS_STEP_W = PHASE_W + LUT_W;
  localparam int MEAS_SUM_W = PHASE_W + DELTA_W;

  // ===========================================================================
  // B0: phase recurrence
  // ===========================================================================
  logic [PHASE_W-1:0]              phase;
  logic [        7:1][PHASE_W-1:0] mult;
  logic [PHASE_W-1:0]              step;
  logic [  LUT_W-1:0]              step_top;
  logic [  PHASE_W:0]              phase_sum;
  logic [DELTA_W-1:0]              delta;

  always_ff @(posedge clk) begin
    if (setup.load) begin
      mult     <= setup.carr_mult;
      step     <= setup.rate.carr_freq << 3;
      step_top <= setup.rate.carr_freq[PHASE_W-1-:LUT_W];
    end
  end

  // the 35-bit step 8 w is split into its low 32 bits and its top 3 bits, so
  // the cycle count grows by the carry plus the sign-extended top bits
  assign phase_sum = {1'b0, phase} + {1'b0, step};
  assign delta     = {step_top[LUT_W-1], step_top} + DELTA_W'(phase_sum[PHASE_W]);

  always_ff @(posedge clk) begin
    if (setup.load) begin
      phase <= setup.dyn.carr_phase;
    end else if (issue.tok_block) begin
      phase <= phase_sum[PHASE_W-1:0];
    end
  end

  // ===========================================================================
  // B0: phase at the sample of m
  // ===========================================================================
  // The step s w of the measurement sample is kept to 35 bits, so the sum
  // with the phase carries the cycle count change of -4 to +4.
  logic [MEAS_STEP_W-1:0] meas_step;
  logic [MEAS_STEP_W-1:0] meas_step_d;
  logic [MEAS_STEP_W-1:0] freq_ext;
  logic [ MEAS_SUM_W-1:0] meas_sum;

  assign freq_ext = {{LUT_W{setup.rate.carr_freq[FREQ_W-1]}}, setup.rate.carr_freq};

  always_comb begin
    case (latch.set_sample)
      3'd0:    meas_step_d = '0;
      3'd1:    meas_step_d = freq_ext;
      3'd2:    meas_step_d = freq_ext << 1;
      3'd3:    meas_step_d = freq_ext + (freq_ext << 1);
      3'd4:    meas_step_d = freq_ext << 2;
      3'd5:    meas_step_d = freq_ext + (freq_ext << 2);
      3'd6:    meas_step_d = (freq_ext << 1) + (freq_ext << 2);
      default: meas_step_d = (freq_ext << 3) - freq_ext;
    endcase
  end

  always_ff @(posedge clk) begin
    if (setup.load) begin
      meas_step <= meas_step_d;
    end
  end

  assign meas_sum = {{DELTA_W{1'b0}}, phase} + {meas_step[MEAS_STEP_W-1], meas_step};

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
  logic [      PHASE_W-1:0]            b1_meas_phase;
  logic [      DELTA_W-1:0]            b1_meas_carry;

  // only the top three bits of each sum index the table
  // verilator lint_off UNUSEDSIGNAL
  always_comb begin
    logic [PHASE_W-1:0] sample_phase;
    sample_top[0] = phase[PHASE_W-1-:LUT_W];
    for (int i = 1; i < BLOCK_SAMPLES; i++) begin
      sample_phase  = phase + mult[i];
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
      b1_block <= issue.tok_block;
      b1_first <= issue.tok_first;
      b1_tag <= issue.tok_tag;
      b1_delta <= delta;
      b1_phase <= sample_top;
      b1_meas_phase <= meas_sum[PHASE_W-1:0];
      b1_meas_carry <= meas_sum[PHASE_W+:DELTA_W];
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

  assign latch.b1_phase = b1_meas_phase;
  assign latch.b1_cycles = cycles_base
                           + {{(CYCLE_W - DELTA_W) {b1_meas_carry[DELTA_W-1]}}, b1_meas_carry};

  // ===========================================================================
  // Visit end
  // ===========================================================================
  assign final_state.carr_phase = issue.tok_block ? phase_sum[PHASE_W-1:0] : phase;
  assign final_state.carr_cycles = cycles;

endmodule
