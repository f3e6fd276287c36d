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

  // The next pass warms up its delay chain while the current pass finishes on
  // the other stream. Each stream reads its own copy of the code buffer.
  for (genvar stream = 0; stream < STREAMS; stream++) begin : g_stream
    wb_acq_lead u_lead (
        .clk       (clk),
        .buf_we    (buf_we),
        .buf_word  (buf_word),
        .buf_wdata (buf_wdata),
        .code_rate (code_rate),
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
