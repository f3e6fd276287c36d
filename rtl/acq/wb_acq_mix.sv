// =============================================================================
// wb_acq_mix.sv : carrier NCO per bin and snapshot mixer
// =============================================================================
module wb_acq_mix
  import wb_pkg::*;
  import wb_acq_pkg::*;
(
    input  logic                                                       clk,
    input  logic                                                       rst_n,
    input  logic                                                       data_valid,
    input  logic                                                       data_first,
    input  blk_flags_t                                                 data_flags,
    input  pass_ctx_t                                                  data_ctx,
    input  logic       [      STREAMS-1:0][FREQ_MULTS-1:0][FREQ_W-1:0] stream_mult,
    input  sample_t    [BLOCK_SAMPLES-1:0]                             samples,
    output logic                                                       mix_valid,
    output blk_flags_t                                                 mix_flags,
    output pass_ctx_t                                                  mix_ctx,
    output mix_t       [BLOCK_SAMPLES-1:0]                             mix_i,
    output mix_t       [BLOCK_SAMPLES-1:0]                             mix_q
);

  localparam int LUT_W = 3;
  localparam int HALF_W = PHASE_W / 2;

  // ===========================================================================
  // Multiples i f of the block's bin, i = 0 to 8
  // ===========================================================================
  function automatic logic [BLOCK_SAMPLES:0][PHASE_W-1:0] multiples(
      input logic [FREQ_MULTS-1:0][FREQ_W-1:0] mult);
    logic [BLOCK_SAMPLES:0][PHASE_W-1:0] value;
    value[0] = '0;
    value[1] = mult[0];
    value[2] = mult[0] << 1;
    value[3] = mult[1];
    value[4] = mult[0] << 2;
    value[5] = mult[2];
    value[6] = mult[1] << 1;
    value[7] = mult[3];
    value[8] = mult[0] << 3;
    return value;
  endfunction

  // ===========================================================================
  // Carrier phase, zero at sample 0 of the snapshot, low half
  // ===========================================================================
  // The phase and the sample phases are added in 16-bit halves. The low half
  // runs a cycle ahead and hands its carries to the high half.
  logic       [BLOCK_SAMPLES:0][PHASE_W-1:0] mult_a;
  logic       [BLOCK_SAMPLES:0][PHASE_W-1:0] mult_b;
  logic       [     HALF_W-1:0]              low_q;
  logic       [     HALF_W-1:0]              low;
  logic       [       HALF_W:0]              low_sum [1:BLOCK_SAMPLES];
  logic                                      a_valid;
  logic                                      a_first;
  logic       [BLOCK_SAMPLES:1]              a_carry;
  blk_flags_t                                a_flags;
  pass_ctx_t                                 a_ctx;

  assign mult_a = multiples(stream_mult[data_flags.stream]);
  assign low    = data_first ? '0 : low_q;

  always_comb begin
    for (int i = 1; i <= BLOCK_SAMPLES; i++) begin
      low_sum[i] = {1'b0, low} + {1'b0, mult_a[i][HALF_W-1:0]};
    end
  end

  always_ff @(posedge clk) begin
    if (data_valid) low_q <= low_sum[BLOCK_SAMPLES][HALF_W-1:0];
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      a_valid <= 1'b0;
    end else begin
      a_valid <= data_valid;
    end
  end

  always_ff @(posedge clk) begin
    a_first <= data_first;
    a_flags <= data_flags;
    a_ctx   <= data_ctx;
    for (int i = 1; i <= BLOCK_SAMPLES; i++) a_carry[i] <= low_sum[i][HALF_W];
  end

  // ===========================================================================
  // High half and table index, aligned with the snapshot read
  // ===========================================================================
  logic       [       HALF_W-1:0]            high_q;
  logic       [       HALF_W-1:0]            high;
  logic       [       HALF_W-1:0]            high_sum  [BLOCK_SAMPLES+1];
  logic                                      b_valid;
  blk_flags_t                                b_flags;
  pass_ctx_t                                 b_ctx;
  logic       [BLOCK_SAMPLES-1:0][LUT_W-1:0] b_top;
  sample_t    [BLOCK_SAMPLES-1:0]            b_samples;

  logic                                      c_valid;
  blk_flags_t                                c_flags;
  pass_ctx_t                                 c_ctx;
  mix_t       [BLOCK_SAMPLES-1:0]            c_i;
  mix_t       [BLOCK_SAMPLES-1:0]            c_q;

  assign mult_b = multiples(stream_mult[a_flags.stream]);
  assign high   = a_first ? '0 : high_q;

  always_comb begin
    high_sum[0] = high;
    for (int i = 1; i <= BLOCK_SAMPLES; i++) begin
      high_sum[i] = high + mult_b[i][PHASE_W-1:HALF_W] + HALF_W'(a_carry[i]);
    end
  end

  always_ff @(posedge clk) begin
    if (a_valid) high_q <= high_sum[BLOCK_SAMPLES];
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      b_valid <= 1'b0;
      c_valid <= 1'b0;
    end else begin
      b_valid <= a_valid;
      c_valid <= b_valid;
    end
  end

  always_ff @(posedge clk) begin
    b_flags   <= a_flags;
    b_ctx     <= a_ctx;
    b_samples <= samples;
    for (int i = 0; i < BLOCK_SAMPLES; i++) b_top[i] <= high_sum[i][HALF_W-1-:LUT_W];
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
    c_flags <= b_flags;
    c_ctx   <= b_ctx;
    for (int n = 0; n < BLOCK_SAMPLES; n++) begin
      p       = b_top[n];
      cos_neg = (p == 3'd2) || (p == 3'd3) || (p == 3'd4) || (p == 3'd5);
      cos_two = (p == 3'd0) || (p == 3'd3) || (p == 3'd4) || (p == 3'd7);
      sin_neg = p[2];
      sin_two = (p == 3'd1) || (p == 3'd2) || (p == 3'd5) || (p == 3'd6);
      c_i[n].neg <= b_samples[n].neg ^ cos_neg;
      c_i[n].mag <= {b_samples[n].mag3, cos_two};
      c_q[n].neg <= !(b_samples[n].neg ^ sin_neg);
      c_q[n].mag <= {b_samples[n].mag3, sin_two};
    end
  end

  // ===========================================================================
  // Output stage, in step with the registered replica taps
  // ===========================================================================
  always_ff @(posedge clk) begin
    if (!rst_n) mix_valid <= 1'b0;
    else mix_valid <= c_valid;
  end

  always_ff @(posedge clk) begin
    mix_flags <= c_flags;
    mix_ctx   <= c_ctx;
    mix_i     <= c_i;
    mix_q     <= c_q;
  end

endmodule
