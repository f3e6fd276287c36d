// =============================================================================
// wb_mixer.sv : carrier table and sample mixer
// =============================================================================
module wb_mixer
  import wb_pkg::*;
(
    input logic                                 clk,
    input logic                                 rst_n,
    input sample_t          [BLOCK_SAMPLES-1:0] samples,
          wb_phase_if.mixer                     phase_in,
          wb_mix_if.mixer                       mix
);

  // ===========================================================================
  // Carrier table, sign and magnitude of cos and sin
  // ===========================================================================
  // magnitude index {sample is 3, carrier is 2} gives 1, 2, 3 or 6
  mix_t [BLOCK_SAMPLES-1:0] mix_i;
  mix_t [BLOCK_SAMPLES-1:0] mix_q;

  always_comb begin
    logic [2:0] p;
    logic       cos_neg;
    logic       cos_two;
    logic       sin_neg;
    logic       sin_two;
    for (int n = 0; n < BLOCK_SAMPLES; n++) begin
      p            = phase_in.phase[n];
      cos_neg      = (p == 3'd2) || (p == 3'd3) || (p == 3'd4) || (p == 3'd5);
      cos_two      = (p == 3'd0) || (p == 3'd3) || (p == 3'd4) || (p == 3'd7);
      sin_neg      = p[2];
      sin_two      = (p == 3'd1) || (p == 3'd2) || (p == 3'd5) || (p == 3'd6);

      mix_i[n].neg = samples[n].neg ^ cos_neg;
      mix_i[n].mag = {samples[n].mag3, cos_two};
      mix_q[n].neg = !(samples[n].neg ^ sin_neg);
      mix_q[n].mag = {samples[n].mag3, sin_two};
    end
  end

  // ===========================================================================
  // Output register
  // ===========================================================================
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mix.tok_valid <= 1'b0;
    end else begin
      mix.tok_valid <= phase_in.tok_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (phase_in.tok_valid) begin
      mix.i <= mix_i;
      mix.q <= mix_q;
    end
  end

endmodule
