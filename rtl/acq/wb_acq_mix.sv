// =============================================================================
// wb_acq_mix.sv : carrier NCO per bin and snapshot mixer
// =============================================================================
module wb_acq_mix
  import wb_pkg::*;
  import wb_acq_pkg::*;
(
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic                           data_valid,
    input  logic                           data_first,
    input  blk_flags_t                     data_flags,
    input  pass_ctx_t                      data_ctx,
    input  logic       [       FREQ_W-1:0] carr_freq,
    input  logic       [       FREQ_W-1:0] carr_freq_next,
    input  sample_t    [BLOCK_SAMPLES-1:0] samples,
    output logic                           mix_valid,
    output blk_flags_t                     mix_flags,
    output pass_ctx_t                      mix_ctx,
    output mix_t       [BLOCK_SAMPLES-1:0] mix_i,
    output mix_t       [BLOCK_SAMPLES-1:0] mix_q
);

  localparam int LUT_W = 3;

  // ===========================================================================
  // Carrier phase, zero at sample 0 of the snapshot
  // ===========================================================================
  logic [BLOCK_SAMPLES-1:1][PHASE_W-1:0] mult;
  logic [      PHASE_W-1:0]              phase_q;
  logic [      PHASE_W-1:0]              phase;
  logic [BLOCK_SAMPLES-1:0][  LUT_W-1:0] top;

  // multiples of the bin frequency, registered a block ahead
  always_ff @(posedge clk) begin
    for (int i = 1; i < BLOCK_SAMPLES; i++) begin
      mult[i] <= carr_freq_next * PHASE_W'(i);
    end
  end

  assign phase = data_first ? '0 : phase_q;

  // only the top three bits of each sample phase index the table
  // verilator lint_off UNUSEDSIGNAL
  always_comb begin
    logic [PHASE_W-1:0] sample_phase;
    top[0] = phase[PHASE_W-1-:LUT_W];
    for (int i = 1; i < BLOCK_SAMPLES; i++) begin
      sample_phase = phase + mult[i];
      top[i]       = sample_phase[PHASE_W-1-:LUT_W];
    end
  end
  // verilator lint_on UNUSEDSIGNAL

  always_ff @(posedge clk) begin
    if (data_valid) phase_q <= phase + (carr_freq << 3);
  end

  // ===========================================================================
  // Table index stage, aligned with the snapshot read
  // ===========================================================================
  logic                                      m1_valid;
  blk_flags_t                                m1_flags;
  pass_ctx_t                                 m1_ctx;
  logic       [BLOCK_SAMPLES-1:0][LUT_W-1:0] m1_top;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      m1_valid  <= 1'b0;
      mix_valid <= 1'b0;
    end else begin
      m1_valid  <= data_valid;
      mix_valid <= m1_valid;
    end
  end

  always_ff @(posedge clk) begin
    m1_flags <= data_flags;
    m1_ctx   <= data_ctx;
    m1_top   <= top;
  end

  // ===========================================================================
  // Mixer: I = s cos(p), Q = -s sin(p)
  // ===========================================================================
  always_ff @(posedge clk) begin
    logic [LUT_W-1:0] p;
    logic             cos_neg;
    logic             cos_two;
    logic             sin_neg;
    logic             sin_two;
    mix_flags <= m1_flags;
    mix_ctx   <= m1_ctx;
    for (int n = 0; n < BLOCK_SAMPLES; n++) begin
      p       = m1_top[n];
      cos_neg = (p == 3'd2) || (p == 3'd3) || (p == 3'd4) || (p == 3'd5);
      cos_two = (p == 3'd0) || (p == 3'd3) || (p == 3'd4) || (p == 3'd7);
      sin_neg = p[2];
      sin_two = (p == 3'd1) || (p == 3'd2) || (p == 3'd5) || (p == 3'd6);
      mix_i[n].neg <= samples[n].neg ^ cos_neg;
      mix_i[n].mag <= {samples[n].mag3, cos_two};
      mix_q[n].neg <= !(samples[n].neg ^ sin_neg);
      mix_q[n].mag <= {samples[n].mag3, sin_two};
    end
  end

endmodule
