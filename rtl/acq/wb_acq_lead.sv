// =============================================================================
// wb_acq_lead.sv : code buffer copy, leading replica and delay line
// =============================================================================
module wb_acq_lead
  import wb_pkg::*;
  import wb_acq_pkg::*;
(
    input  logic                                                 clk,
    input  logic                                                 buf_we,
    input  logic        [     BUF_WORD_W-1:0]                    buf_word,
    input  logic        [    CODE_WORD_W-1:0]                    buf_wdata,
    input  logic        [    BLOCK_SAMPLES:1][  RATE_MULT_W-1:0] mult,
    input  logic        [         CHIP_W-1:0]                    code_len,
    input  logic                                                 boc_en,
    input  logic        [         STEP_W-1:0]                    hyp_step,
    input  logic                                                 lead_valid,
    input  logic                                                 lead_first,
    input  code_phase_t                                          pass_phase,
    output logic        [ACQ_CORRELATORS-1:0][BLOCK_SAMPLES-1:0] taps
);

  localparam int ADV_W = 2;
  localparam int HALF_W = FRAC_W / 2;
  localparam int HIGH_W = RATE_MULT_W - HALF_W;
  localparam int WIN_W = 2 * CODE_WORD_W;
  localparam int WIN_IDX_W = CHIP_OFS_W + 1;
  localparam int SHIFT_W = $clog2(ACQ_STEP_MAX);
  localparam int NEAR_STEP_MAX = BLOCK_SAMPLES - 1;
  localparam int NEAR_W = (ACQ_CORRELATORS - 1) * NEAR_STEP_MAX;
  localparam int NEAR_EXT_W = NEAR_W + BLOCK_SAMPLES;
  localparam int HIST_W = ACQ_STEP_MAX;

  // ===========================================================================
  // Code NCO, one block per cycle, in 16-bit halves
  // ===========================================================================
  // The low half of the fraction runs a cycle ahead of the high half, and the
  // chip a cycle behind it.
  logic [     HALF_W-1:0] low_q;
  logic [     HALF_W-1:0] low;
  logic [       HALF_W:0] low_sum [1:BLOCK_SAMPLES];
  logic                   h_valid;
  logic                   h_first;
  logic [     HALF_W-1:0] h_load;
  logic [     CHIP_W-1:0] h_chip;
  logic [BLOCK_SAMPLES:1] h_carry;

  assign low = lead_first ? pass_phase.frac[HALF_W-1:0] : low_q;

  always_comb begin
    for (int i = 1; i <= BLOCK_SAMPLES; i++) begin
      low_sum[i] = {1'b0, low} + {1'b0, mult[i][HALF_W-1:0]};
    end
  end

  always_ff @(posedge clk) begin
    if (lead_valid) low_q <= low_sum[BLOCK_SAMPLES][HALF_W-1:0];
    h_valid <= lead_valid;
    h_first <= lead_first;
    if (lead_first) begin
      h_load <= pass_phase.frac[FRAC_W-1:HALF_W];
      h_chip <= pass_phase.chip;
    end
    for (int i = 1; i <= BLOCK_SAMPLES; i++) h_carry[i] <= low_sum[i][HALF_W];
  end

  // high half: chip advance and BOC bit of every sample
  logic [       HALF_W-1:0]            high_q;
  logic [       HALF_W-1:0]            high;
  logic [       HIGH_W-1:0]            high_sum[1:BLOCK_SAMPLES];
  logic                                c_valid;
  logic                                c_first;
  logic [       CHIP_W-1:0]            c_load;
  logic [  BLOCK_SAMPLES:0][ADV_W-1:0] c_adv;
  logic [BLOCK_SAMPLES-1:0]            c_boc;

  assign high = h_first ? h_load : high_q;

  always_comb begin
    for (int i = 1; i <= BLOCK_SAMPLES; i++) begin
      high_sum[i] = HIGH_W'(high) + mult[i][RATE_MULT_W-1:HALF_W] + HIGH_W'(h_carry[i]);
    end
  end

  always_ff @(posedge clk) begin
    if (h_valid) high_q <= high_sum[BLOCK_SAMPLES][HALF_W-1:0];
    c_valid  <= h_valid;
    c_first  <= h_first;
    c_load   <= h_chip;
    c_adv[0] <= '0;
    c_boc[0] <= high[HALF_W-1] && boc_en;
    for (int i = 1; i <= BLOCK_SAMPLES; i++) c_adv[i] <= high_sum[i][HALF_W+:ADV_W];
    for (int i = 1; i < BLOCK_SAMPLES; i++) c_boc[i] <= high_sum[i][HALF_W-1] && boc_en;
  end

  // chip of the block, and the chip of the next one modulo L
  logic [CHIP_W-1:0] len_m1;
  logic [CHIP_W-1:0] len_m2;
  logic [CHIP_W-1:0] chip_q;
  logic [CHIP_W-1:0] chip;
  logic [CHIP_W-1:0] chip_next;
  logic              chip_last;
  logic              chip_second_last;

  always_ff @(posedge clk) begin
    len_m1 <= code_len - CHIP_W'(1);
    len_m2 <= code_len - CHIP_W'(2);
  end

  assign chip             = c_first ? c_load : chip_q;
  assign chip_last        = (chip == len_m1);
  assign chip_second_last = (chip == len_m2);

  always_comb begin
    case (c_adv[BLOCK_SAMPLES])
      2'd0: chip_next = chip;
      2'd1: chip_next = chip_last ? '0 : chip + CHIP_W'(1);
      default: chip_next = chip_last ? CHIP_W'(1) : (chip_second_last ? '0 : chip + CHIP_W'(2));
    endcase
  end

  always_ff @(posedge clk) begin
    if (c_valid) chip_q <= chip_next;
  end

  // ===========================================================================
  // Code buffer, even and odd words
  // ===========================================================================
  logic [BUF_WORD_W-1:0]                  word;
  logic [           1:0][BANK_ADDR_W-1:0] bank_addr;
  logic [           1:0][CODE_WORD_W-1:0] bank_rdata;

  assign word = BUF_WORD_W'(chip >> CHIP_OFS_W);

  always_comb begin
    if (buf_we) begin
      bank_addr[0] = BANK_ADDR_W'(buf_word >> 1);
      bank_addr[1] = BANK_ADDR_W'(buf_word >> 1);
    end else begin
      bank_addr[0] = BANK_ADDR_W'((word + BUF_WORD_W'(1)) >> 1);
      bank_addr[1] = BANK_ADDR_W'(word >> 1);
    end
  end

  for (genvar bank = 0; bank < 2; bank++) begin : g_bank
    wb_ram_sp #(
        .DEPTH(BANK_DEPTH),
        .WIDTH(CODE_WORD_W),
        .MACRO("fakeram7_256x32")
    ) u_buf (
        .clk  (clk),
        .en   ((buf_we && (buf_word[0] == 1'(bank))) || (c_valid && !buf_we)),
        .we   (buf_we),
        .addr (bank_addr[bank]),
        .wdata(buf_wdata),
        .rdata(bank_rdata[bank])
    );
  end

  // ===========================================================================
  // Chips of the block from the two-word window
  // ===========================================================================
  logic [   CHIP_OFS_W-1:0]            offset_q;
  logic                                odd_q;
  logic [BLOCK_SAMPLES-1:0][ADV_W-1:0] adv_q;
  logic [BLOCK_SAMPLES-1:0]            boc_q;
  logic [        WIN_W-1:0]            window;
  logic [BLOCK_SAMPLES-1:0]            lead;

  always_ff @(posedge clk) begin
    offset_q <= chip[CHIP_OFS_W-1:0];
    odd_q    <= word[0];
    boc_q    <= c_boc;
    for (int i = 0; i < BLOCK_SAMPLES; i++) adv_q[i] <= c_adv[i];
  end

  assign window = odd_q ? {bank_rdata[0], bank_rdata[1]} : {bank_rdata[1], bank_rdata[0]};

  always_comb begin
    for (int i = 0; i < BLOCK_SAMPLES; i++) begin
      lead[i] = window[WIN_IDX_W'(offset_q)+WIN_IDX_W'(adv_q[i])] ^ boc_q[i];
    end
  end

  logic [  BLOCK_SAMPLES-1:0]                    newest;
  logic [ACQ_CORRELATORS-1:0][BLOCK_SAMPLES-1:0] taps_next;

  always_ff @(posedge clk) begin
    newest <= lead;
  end

  assign taps_next[0] = newest;

  // ===========================================================================
  // Delay line, h steps of delay for correlator h
  // ===========================================================================
  // Correlator h takes the replica of correlator h - 1 one step later. A step
  // of eight samples or more comes from the last eight blocks of that replica,
  // so every tap shifts a 64-bit history by one amount instead of choosing
  // among h x 64 positions. A shorter step would need the block in flight,
  // so it comes from the last 105 samples of the leading replica.
  logic [         NEAR_W-1:0]             near;
  logic [     NEAR_EXT_W-1:0]             near_ext;
  logic [        SHIFT_W-1:0]             step_index;
  logic [        SHIFT_W-1:0]             far_shift;
  logic                                   step_near;
  logic [ACQ_CORRELATORS-2:0][HIST_W-1:0] history;

  assign near_ext   = {newest, near};
  assign history[0] = near[NEAR_W-1-:HIST_W];

  always_ff @(posedge clk) begin
    near       <= near_ext[NEAR_EXT_W-1:BLOCK_SAMPLES];
    step_index <= SHIFT_W'(hyp_step - STEP_W'(1));
    step_near  <= (hyp_step <= STEP_W'(NEAR_STEP_MAX));
  end

  // the history holds 64 - step samples before the wanted ones
  assign far_shift = ~step_index;

  // Shift by the largest amount first, so each later stage is narrower.
  function automatic logic [BLOCK_SAMPLES-1:0] pick(input logic [HIST_W-1:0] samples,
                                                    input logic [SHIFT_W-1:0] amount);
    logic [HIST_W-1:0] shifted;
    shifted = samples;
    for (int b = SHIFT_W - 1; b >= 0; b--) begin
      if (amount[b]) shifted = shifted >> (1 << b);
    end
    return shifted[BLOCK_SAMPLES-1:0];
  endfunction

  for (genvar h = 1; h < ACQ_CORRELATORS; h++) begin : g_tap
    logic [NEAR_STEP_MAX-1:0][BLOCK_SAMPLES-1:0] near_choice;
    logic [BLOCK_SAMPLES-1:0]                    far;
    logic [BLOCK_SAMPLES-1:0]                    tap;

    always_comb begin
      for (int k = 0; k < NEAR_STEP_MAX; k++) begin
        near_choice[k] = near_ext[NEAR_W-h*(k+1)+:BLOCK_SAMPLES];
      end
    end

    assign far = pick(history[h-1], far_shift);
    assign tap = step_near ? near_choice[step_index[2:0]] : far;

    assign taps_next[h] = tap;

    if (h < ACQ_CORRELATORS - 1) begin : g_history
      always_ff @(posedge clk) begin
        history[h] <= {tap, history[h][HIST_W-1:BLOCK_SAMPLES]};
      end
    end
  end

  // The taps are registered, because each fans out to every correlator. The
  // newest samples of the history and of the near line equal the taps, so the
  // taps are kept in a module of their own and not merged with them.
  wb_port_reg #(
      .WIDTH     (ACQ_CORRELATORS * BLOCK_SAMPLES),
      .HAS_RESET (1'b0),
      .HAS_ENABLE(1'b0)
  ) u_taps (
      .clk  (clk),
      .rst_n(1'b1),
      .en   (1'b1),
      .d    (taps_next),
      .q    (taps)
  );

endmodule
