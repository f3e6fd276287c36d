// =============================================================================
// wb_acq_replica.sv : two replica streams for overlapping passes
// =============================================================================
module wb_acq_replica
  import wb_pkg::*;
  import wb_acq_pkg::*;
(
    input  logic                                                                  clk,
    input  logic                                                                  buf_we,
    input  logic        [ BUF_WORD_W-1:0]                                         buf_word,
    input  logic        [CODE_WORD_W-1:0]                                         buf_wdata,
    input  logic        [     FRAC_W-1:0]                                         code_rate,
    input  logic        [     CHIP_W-1:0]                                         code_len,
    input  logic                                                                  boc_en,
    input  logic        [     STEP_W-1:0]                                         hyp_step,
    input  logic        [    STREAMS-1:0]                                         lead_valid,
    input  logic        [    STREAMS-1:0]                                         lead_first,
    input  code_phase_t                                                           pass_phase,
    output logic        [    STREAMS-1:0][ACQ_CORRELATORS-1:0][BLOCK_SAMPLES-1:0] taps
);

  localparam int HALF_W = FRAC_W / 2;
  localparam int HIGH_W = RATE_MULT_W - HALF_W;

  // ===========================================================================
  // Multiples of the code rate, shared by the streams
  // ===========================================================================
  // The rate is constant through a search, so the odd multiples take two
  // cycles in halves: 3 r = 2 r + r, 5 r = 4 r + r, 7 r = 8 r - r.
  logic [BLOCK_SAMPLES:1][RATE_MULT_W-1:0] mult;
  logic [            3:1][       HALF_W:0] odd_lo;
  logic [            3:1][RATE_MULT_W-1:0] shifted;
  logic [            3:1][RATE_MULT_W-1:0] odd;

  always_comb begin
    for (int k = 1; k <= 3; k++) shifted[k] = RATE_MULT_W'(code_rate) << k;
  end

  always_ff @(posedge clk) begin
    for (int k = 1; k <= 3; k++) begin
      if (k == 3) begin
        odd_lo[k] <= {1'b0, shifted[k][HALF_W-1:0]} - {1'b0, code_rate[HALF_W-1:0]};
        odd[k][RATE_MULT_W-1:HALF_W] <= shifted[k][RATE_MULT_W-1:HALF_W]
                                        - HIGH_W'(code_rate[FRAC_W-1:HALF_W]) - HIGH_W'(odd_lo[k][HALF_W]);
      end else begin
        odd_lo[k] <= {1'b0, shifted[k][HALF_W-1:0]} + {1'b0, code_rate[HALF_W-1:0]};
        odd[k][RATE_MULT_W-1:HALF_W] <= shifted[k][RATE_MULT_W-1:HALF_W]
                                        + HIGH_W'(code_rate[FRAC_W-1:HALF_W]) + HIGH_W'(odd_lo[k][HALF_W]);
      end
      odd[k][HALF_W-1:0] <= odd_lo[k][HALF_W-1:0];
    end
  end

  assign mult[1] = RATE_MULT_W'(code_rate);
  assign mult[2] = RATE_MULT_W'(code_rate) << 1;
  assign mult[3] = odd[1];
  assign mult[4] = RATE_MULT_W'(code_rate) << 2;
  assign mult[5] = odd[2];
  assign mult[6] = odd[1] << 1;
  assign mult[7] = odd[3];
  assign mult[8] = RATE_MULT_W'(code_rate) << 3;

  // ===========================================================================
  // Streams
  // ===========================================================================
  // The next pass warms up its delay chain while the current pass finishes on
  // the other stream. Each stream reads its own copy of the code buffer.
  for (genvar stream = 0; stream < STREAMS; stream++) begin : g_stream
    wb_acq_lead u_lead (
        .clk       (clk),
        .buf_we    (buf_we),
        .buf_word  (buf_word),
        .buf_wdata (buf_wdata),
        .mult      (mult),
        .code_len  (code_len),
        .boc_en    (boc_en),
        .hyp_step  (hyp_step),
        .lead_valid(lead_valid[stream]),
        .lead_first(lead_first[stream]),
        .pass_phase(pass_phase),
        .taps      (taps[stream])
    );
  end

endmodule
