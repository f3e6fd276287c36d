// =============================================================================
// wb_acq_lead.sv : code buffer copy, leading replica and delay chain
// =============================================================================
module wb_acq_lead
  import wb_pkg::*;
  import wb_acq_pkg::*;
(
    input  logic                                                 clk,
    input  logic                                                 buf_we,
    input  logic        [     BUF_WORD_W-1:0]                    buf_word,
    input  logic        [    CODE_WORD_W-1:0]                    buf_wdata,
    input  logic        [         FRAC_W-1:0]                    code_rate,
    input  logic        [         CHIP_W-1:0]                    code_len,
    input  logic                                                 boc_en,
    input  logic        [         STEP_W-1:0]                    hyp_step,
    input  logic                                                 lead_valid,
    input  logic                                                 lead_first,
    input  code_phase_t                                          pass_phase,
    output logic        [ACQ_CORRELATORS-1:0][BLOCK_SAMPLES-1:0] taps
);

  localparam int MULT_W = FRAC_W + 2;
  localparam int ADV_W = 2;
  localparam int WIN_W = 2 * CODE_WORD_W;
  localparam int WIN_IDX_W = CHIP_OFS_W + 1;
  localparam int HIST_W = ACQ_STEP_MAX;
  localparam int EXT_W = HIST_W + BLOCK_SAMPLES;
  localparam int SHIFT_W = STEP_W;

  // ===========================================================================
  // Code NCO, one block per cycle
  // ===========================================================================
  logic        [  BLOCK_SAMPLES:1][MULT_W-1:0] mult;
  code_phase_t                                 nco_q;
  code_phase_t                                 cur;
  logic        [  BLOCK_SAMPLES:1][MULT_W-1:0] frac_sum;
  logic        [  BLOCK_SAMPLES:0][ ADV_W-1:0] adv;
  logic        [BLOCK_SAMPLES-1:0]             boc;
  logic        [       CHIP_W-1:0]             chip_next;
  logic                                        chip_last;
  logic                                        chip_second_last;

  // multiples of the rate, constant through a search
  always_ff @(posedge clk) begin
    for (int i = 1; i <= BLOCK_SAMPLES; i++) begin
      mult[i] <= MULT_W'(code_rate) * MULT_W'(i);
    end
  end

  assign cur = lead_first ? pass_phase : nco_q;

  always_comb begin
    adv[0] = '0;
    boc[0] = cur.frac[FRAC_W-1];
    for (int i = 1; i <= BLOCK_SAMPLES; i++) begin
      frac_sum[i] = MULT_W'(cur.frac) + mult[i];
      adv[i]      = frac_sum[i][FRAC_W+:ADV_W];
    end
    for (int i = 1; i < BLOCK_SAMPLES; i++) begin
      boc[i] = frac_sum[i][FRAC_W-1] && boc_en;
    end
    boc[0] = boc[0] && boc_en;
  end

  assign chip_last        = (cur.chip == code_len - CHIP_W'(1));
  assign chip_second_last = (cur.chip == code_len - CHIP_W'(2));

  always_comb begin
    case (adv[BLOCK_SAMPLES])
      2'd0: chip_next = cur.chip;
      2'd1: chip_next = chip_last ? '0 : cur.chip + CHIP_W'(1);
      default: chip_next = chip_last ? CHIP_W'(1) : (chip_second_last ? '0 : cur.chip + CHIP_W'(2));
    endcase
  end

  always_ff @(posedge clk) begin
    if (lead_valid) begin
      nco_q.chip <= chip_next;
      nco_q.frac <= frac_sum[BLOCK_SAMPLES][FRAC_W-1:0];
    end
  end

  // ===========================================================================
  // Code buffer, even and odd words
  // ===========================================================================
  logic [BUF_WORD_W-1:0]                  word;
  logic [           1:0][BANK_ADDR_W-1:0] bank_addr;
  logic [           1:0][CODE_WORD_W-1:0] bank_rdata;

  assign word = BUF_WORD_W'(cur.chip >> CHIP_OFS_W);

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
        .en   ((buf_we && (buf_word[0] == 1'(bank))) || (lead_valid && !buf_we)),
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
    offset_q <= cur.chip[CHIP_OFS_W-1:0];
    odd_q    <= word[0];
    boc_q    <= boc;
    for (int i = 0; i < BLOCK_SAMPLES; i++) adv_q[i] <= adv[i];
  end

  assign window = odd_q ? {bank_rdata[0], bank_rdata[1]} : {bank_rdata[1], bank_rdata[0]};

  always_comb begin
    for (int i = 0; i < BLOCK_SAMPLES; i++) begin
      lead[i] = window[WIN_IDX_W'(offset_q)+WIN_IDX_W'(adv_q[i])] ^ boc_q[i];
    end
  end

  always_ff @(posedge clk) begin
    taps[0] <= lead;
  end

  // ===========================================================================
  // Delay chain, one step of delay and one cycle per stage
  // ===========================================================================
  // Stage h holds the last 64 samples of stage h - 1, so sample 8 b + i of
  // stage h is bit 64 + i - step of {block b, history}.
  logic [SHIFT_W-1:0] shift;

  always_ff @(posedge clk) begin
    shift <= SHIFT_W'(HIST_W) - hyp_step;
  end

  for (genvar stage = 1; stage < ACQ_CORRELATORS; stage++) begin : g_stage
    logic [HIST_W-1:0] hist;
    logic [ EXT_W-1:0] ext;

    assign ext = {taps[stage-1], hist};

    always_ff @(posedge clk) begin
      hist        <= ext[EXT_W-1:BLOCK_SAMPLES];
      taps[stage] <= BLOCK_SAMPLES'(ext >> shift);
    end
  end

endmodule
