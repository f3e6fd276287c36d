// =============================================================================
// wb_chan_regs.sv : channel page registers and command checks
// =============================================================================
module wb_chan_regs
  import wb_pkg::*;
#(
    parameter int NUM_CHANNELS = 64,
    parameter int NUM_ARMS     = 6,
    parameter int NUM_BANDS    = 2,
    parameter int CODE_SLOTS   = 36,
    parameter int POS_BITS     = wb_pkg::POS_W,
    parameter int HALT_LAG     = wb_pkg::OVERRUN_LAG,
    parameter int AHEAD_MAX    = wb_pkg::FUTURE_LIMIT
) (
    input logic clk,
    input logic rst_n,

    wb_reg_if.slave        regs,
    wb_bank_word_if.master bank,

    input logic        [   NUM_BANDS-1:0][BLK_IDX_W-1:0] head,
    input own_state_e  [NUM_CHANNELS-1:0]                own,
    input logic        [NUM_CHANNELS-1:0]                stopping,
    input logic        [NUM_CHANNELS-1:0]                meas_pending,
    input logic        [NUM_CHANNELS-1:0]                commit,
    input logic        [NUM_CHANNELS-1:0]                waiting,
    input chan_cause_e [NUM_CHANNELS-1:0]                cause,
    input band_e       [NUM_CHANNELS-1:0]                band,

    output logic                       enable_valid,
    output logic        [    CH_W-1:0] enable_ch,
    output logic                       enable_ok,
    output chan_cause_e                enable_cause,
    output logic        [POS_BITS-1:0] enable_pos,
    output band_e                      enable_band,
    output logic                       disable_valid,
    output logic        [    CH_W-1:0] disable_ch,
    output logic                       commit_valid,
    output logic        [    CH_W-1:0] commit_ch,
    output logic                       hold_valid,
    output logic        [    CH_W-1:0] hold_ch
);

  localparam int IDX_W = (NUM_CHANNELS > 1) ? $clog2(NUM_CHANNELS) : 1;
  localparam int WORD_W = 32;
  localparam int WORD_SEL_W = 5;
  localparam int DYN_ACC_W = DYN_ROW_W + acc_row_w(NUM_ARMS);
  localparam bit HAS_DATA = (NUM_ARMS == MAX_ARMS);

  localparam int CFG_WORDS = (CFG_ROW_W + WORD_W - 1) / WORD_W;
  localparam int RATE_WORDS = (RATE_ROW_W + WORD_W - 1) / WORD_W;
  localparam int DYN_WORDS = (DYN_ACC_W + WORD_W - 1) / WORD_W;
  localparam int SHADOW_WORDS = (SHADOW_ROW_W + WORD_W - 1) / WORD_W;
  localparam int LOOP_WORDS = (LOOP_ROW_W + WORD_W - 1) / WORD_W;
  localparam int SEC_WORDS = (SEC_ROW_W + WORD_W - 1) / WORD_W;

  // enable reads: config, rate, the first dynamic word, secondary
  localparam int EN_RATE_BASE = CFG_WORDS;
  localparam int EN_DYN_BASE = EN_RATE_BASE + RATE_WORDS;
  localparam int EN_SEC_BASE = EN_DYN_BASE + 1;
  localparam int EN_STEPS = EN_SEC_BASE + SEC_WORDS;
  localparam int STEP_W = $clog2(EN_STEPS + 1);

  // row word of the code rate and of the band, in both rate and shadow rows
  localparam int RATE_CODE_WORD = FREQ_W / WORD_W;
  localparam int RATE_BAND_WORD = (FREQ_W + FRAC_W) / WORD_W;
  localparam int RATE_BAND_BIT = (FREQ_W + FRAC_W) % WORD_W;

  // commit target and mask in the shadow row
  localparam int TARGET_LSB = SHADOW_ROW_W - COMMIT_MASK_W - BLK_IDX_W;
  localparam int MASK_LSB = SHADOW_ROW_W - COMMIT_MASK_W;
  localparam int MASK_WORD = MASK_LSB / WORD_W;
  localparam int MASK_BIT = MASK_LSB % WORD_W;
  localparam int SHADOW_PAD = SHADOW_WORDS * WORD_W;
  localparam logic [BLK_IDX_W-1:0] HALF_RANGE = BLK_IDX_W'(1) << (BLK_IDX_W - 1);

  // ---------------------------------------------------------------------------
  // Words that the checks need
  // ---------------------------------------------------------------------------
  function automatic logic [CFG_WORDS-1:0] cfg_needed();
    cfg_row_t                        row;
    logic     [CFG_WORDS*WORD_W-1:0] flat;
    logic     [       CFG_WORDS-1:0] needed;
    row            = '0;
    row.code_len   = '1;
    row.code_src   = CODE_SRC_MEMORY;
    row.sec_en     = 1'b1;
    row.data_en    = 1'b1;
    row.track_slot = '1;
    row.data_slot  = '1;
    row.el_spacing = '1;
    row.vv_spacing = '1;
    row.track_len  = '1;
    row.data_len   = '1;
    flat           = (CFG_WORDS * WORD_W)'(row);
    for (int w = 0; w < CFG_WORDS; w++) needed[w] = |flat[w*WORD_W+:WORD_W];
    return needed;
  endfunction

  function automatic logic [RATE_WORDS-1:0] rate_needed();
    rate_row_t                         row;
    logic      [RATE_WORDS*WORD_W-1:0] flat;
    logic      [       RATE_WORDS-1:0] needed;
    row           = '0;
    row.code_rate = '1;
    row.band      = BAND_L5;
    flat          = (RATE_WORDS * WORD_W)'(row);
    for (int w = 0; w < RATE_WORDS; w++) needed[w] = |flat[w*WORD_W+:WORD_W];
    return needed;
  endfunction

  function automatic logic [SEC_WORDS-1:0] sec_needed();
    sec_row_t                        row;
    logic     [SEC_WORDS*WORD_W-1:0] flat;
    logic     [       SEC_WORDS-1:0] needed;
    row         = '0;
    row.sec_len = '1;
    flat        = (SEC_WORDS * WORD_W)'(row);
    for (int w = 0; w < SEC_WORDS; w++) needed[w] = |flat[w*WORD_W+:WORD_W];
    return needed;
  endfunction

  function automatic logic [SHADOW_WORDS-1:0] target_needed();
    logic [  SHADOW_PAD-1:0] flat;
    logic [SHADOW_WORDS-1:0] needed;
    flat = '0;
    flat[TARGET_LSB+:BLK_IDX_W] = '1;
    flat[MASK_LSB+:COMMIT_MASK_W] = '1;
    for (int w = 0; w < SHADOW_WORDS; w++) needed[w] = |flat[w*WORD_W+:WORD_W];
    return needed;
  endfunction

  localparam logic [CFG_WORDS-1:0] CFG_NEEDED = cfg_needed();
  localparam logic [RATE_WORDS-1:0] RATE_NEEDED = rate_needed();
  localparam logic [SEC_WORDS-1:0] SEC_NEEDED = sec_needed();
  localparam logic [SHADOW_WORDS-1:0] TARGET_NEEDED = target_needed();

  typedef enum logic [3:0] {
    REG_IDLE      = 4'd0,
    REG_WORD      = 4'd1,
    REG_EN_READ   = 4'd2,
    REG_EN_CHECK  = 4'd3,
    REG_EN_DECIDE = 4'd4,
    REG_CMT_READ  = 4'd5,
    REG_CMT_CHECK = 4'd6,
    REG_CMT_WRITE = 4'd7,
    REG_DONE      = 4'd8
  } reg_state_e;

  // ---------------------------------------------------------------------------
  // Address decode
  // ---------------------------------------------------------------------------
  localparam logic [2:0] SEL_CFG = 3'd0;
  localparam logic [2:0] SEL_RATE = 3'd1;
  localparam logic [2:0] SEL_SHADOW = 3'd4;
  localparam logic [2:0] SEL_LOOP = 3'd5;
  localparam logic [2:0] SEL_SEC = 3'd6;
  localparam logic [2:0] SEL_CTRL = 3'd7;

  localparam logic [CHAN_PAGE_W-1:0] OFS_CMD = wb_regs_pkg::PAGE_CMD;
  localparam logic [CHAN_PAGE_W-1:0] OFS_STATUS = wb_regs_pkg::PAGE_STATUS;
  localparam logic [CHAN_PAGE_W-1:0] OFS_COMMIT = wb_regs_pkg::PAGE_COMMIT;

  logic  [       CH_W-1:0] req_ch;
  logic  [      IDX_W-1:0] req_idx;
  logic  [CHAN_PAGE_W-1:0] req_ofs;
  logic                    req_page_ok;
  logic                    req_row;
  bank_e                   req_bank;
  logic  [ WORD_SEL_W-1:0] req_word;
  logic                    req_word_ok;
  logic                    req_owner_ok;
  logic                    req_value_ok;
  logic                    req_rate_like;

  assign req_ch = regs.addr[CHAN_PAGE_W+:CH_W];
  assign req_idx = req_ch[IDX_W-1:0];
  assign req_ofs = regs.addr[CHAN_PAGE_W-1:0];
  assign req_page_ok = (regs.addr[HADDR_W-1:16] == CHAN_BASE[HADDR_W-1:16])
                       && (32'(req_ch) < NUM_CHANNELS)
                       && (regs.addr[1:0] == 2'b00)
                       && !req_ofs[CHAN_PAGE_W-1];
  assign req_row = (req_ofs[8:6] != SEL_CTRL);

  always_comb begin
    req_bank    = BANK_CFG;
    req_word    = WORD_SEL_W'(req_ofs[5:2]);
    req_word_ok = 1'b0;
    unique case (req_ofs[8:6])
      SEL_CFG: begin
        req_bank    = BANK_CFG;
        req_word_ok = (32'(req_word) < CFG_WORDS);
      end
      SEL_RATE: begin
        req_bank    = BANK_RATE;
        req_word_ok = (32'(req_word) < RATE_WORDS);
      end
      SEL_SHADOW: begin
        req_bank    = BANK_SHADOW;
        req_word_ok = (32'(req_word) < SHADOW_WORDS);
      end
      SEL_LOOP: begin
        req_bank    = BANK_LOOP;
        req_word_ok = (32'(req_word) < LOOP_WORDS);
      end
      SEL_SEC: begin
        req_bank    = BANK_SEC;
        req_word_ok = (32'(req_word) < SEC_WORDS);
      end
      SEL_CTRL: begin
        req_bank    = BANK_CFG;
        req_word_ok = 1'b0;
      end
      default: begin
        req_bank    = BANK_DYN;
        req_word    = req_ofs[6:2];
        req_word_ok = (32'(req_word) < DYN_WORDS);
      end
    endcase
  end

  // Rows other than the shadow belong to the host only while the channel is
  // inactive. The shadow is locked while a commit is pending.
  assign req_owner_ok  = (req_bank == BANK_SHADOW) ? !commit[req_idx]
                                                   : (own[req_idx] == OWN_INACTIVE);
  assign req_rate_like = (req_bank == BANK_RATE) || (req_bank == BANK_SHADOW);

  always_comb begin
    req_value_ok = 1'b1;
    if (req_rate_like && (32'(req_word) == RATE_CODE_WORD) && (regs.wdata > CODE_RATE_MAX))
      req_value_ok = 1'b0;
    if (req_rate_like && (32'(req_word) == RATE_BAND_WORD) && (NUM_BANDS == 1)
        && regs.wdata[RATE_BAND_BIT])
      req_value_ok = 1'b0;
  end

  // ---------------------------------------------------------------------------
  // Access sequencer
  // ---------------------------------------------------------------------------
  reg_state_e                         state_q;
  logic                               done_q;
  logic       [             CH_W-1:0] ch_q;
  logic       [            IDX_W-1:0] ch_idx;
  logic                               done_err_q;
  logic       [           WORD_W-1:0] done_rdata_q;
  logic       [           STEP_W-1:0] step_q;
  logic       [    COMMIT_MASK_W-1:0] mask_q;

  logic                               word_req_q;
  logic                               word_we_q;
  bank_e                              word_bank_q;
  logic       [       WORD_SEL_W-1:0] word_sel_q;
  logic       [           WORD_W-1:0] word_wdata_q;

  // Captured rows. Only the words that the checks need are written, and the
  // checks read single fields, so most bits stay unused.
  /* verilator lint_off UNUSEDSIGNAL */
  logic       [ CFG_WORDS*WORD_W-1:0] cfg_cap_q;
  logic       [RATE_WORDS*WORD_W-1:0] rate_cap_q;
  logic       [        BLK_IDX_W-1:0] start_cap_q;
  logic       [ SEC_WORDS*WORD_W-1:0] sec_cap_q;
  logic       [       SHADOW_PAD-1:0] shadow_cap_q;
  /* verilator lint_on UNUSEDSIGNAL */

  // step of the enable read sequence
  bank_e                              step_bank;
  logic       [       WORD_SEL_W-1:0] step_word;
  logic                               step_needed;

  always_comb begin
    step_bank   = BANK_CFG;
    step_word   = '0;
    step_needed = 1'b0;
    if (32'(step_q) < EN_RATE_BASE) begin
      step_bank   = BANK_CFG;
      step_word   = WORD_SEL_W'(step_q);
      step_needed = CFG_NEEDED[32'(step_q)];
    end else if (32'(step_q) < EN_DYN_BASE) begin
      step_bank   = BANK_RATE;
      step_word   = WORD_SEL_W'(32'(step_q) - EN_RATE_BASE);
      step_needed = RATE_NEEDED[32'(step_q)-EN_RATE_BASE];
    end else if (32'(step_q) < EN_SEC_BASE) begin
      step_bank   = BANK_DYN;
      step_word   = '0;
      step_needed = 1'b1;
    end else if (32'(step_q) < EN_STEPS) begin
      step_bank   = BANK_SEC;
      step_word   = WORD_SEL_W'(32'(step_q) - EN_SEC_BASE);
      step_needed = SEC_NEEDED[32'(step_q)-EN_SEC_BASE];
    end
  end

  // step of the commit target read
  logic target_needed_now;

  assign target_needed_now = (32'(step_q) < SHADOW_WORDS) && TARGET_NEEDED[32'(step_q)];

  // ---------------------------------------------------------------------------
  // Head copy and steps
  // ---------------------------------------------------------------------------
  // The checks test the limits against a local copy of the head, one cycle
  // old, to keep the head's fanout out of these paths. The head steps once in
  // every cycle while the sample FIFO drains a backlog, so the decision counts
  // the steps made since then and picks the matching limit. Every step is +1
  // and toggles the lowest bit, so the steps are counted from that bit alone.
  logic [NUM_BANDS-1:0][BLK_IDX_W-1:0] head_q;
  logic [NUM_BANDS-1:0]                head_step_q;
  logic [NUM_BANDS-1:0]                head_step_now;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head_q      <= '0;
      head_step_q <= '0;
    end else begin
      head_q      <= head;
      head_step_q <= head_step_now;
    end
  end

  for (genvar b = 0; b < NUM_BANDS; b++) begin : g_head_step_now
    assign head_step_now[b] = head[b][0] ^ head_q[b][0];
  end

  // ---------------------------------------------------------------------------
  // Enable checks
  // ---------------------------------------------------------------------------
  /* verilator lint_off UNUSEDSIGNAL */
  cfg_row_t                    en_cfg;
  rate_row_t                   en_rate;
  sec_row_t                    en_sec;
  /* verilator lint_on UNUSEDSIGNAL */
  logic        [BLK_IDX_W-1:0] start_ahead     [NUM_BANDS];
  logic                        en_band_idx;
  chan_cause_e                 en_cause_d;
  chan_cause_e                 en_cause_q;
  logic        [          2:0] code_slots_used;

  for (genvar b = 0; b < NUM_BANDS; b++) begin : g_start_ahead
    wb_blk_diff #(
        .REGISTERED(1'b0)
    ) u_start_ahead (
        .clk (clk),
        .load(1'b0),
        .blk (start_cap_q),
        .head(head_q[b]),
        .diff(start_ahead[b])
    );
  end

  assign en_cfg = cfg_row_t'(cfg_cap_q[CFG_ROW_W-1:0]);
  assign en_rate = rate_row_t'(rate_cap_q[RATE_ROW_W-1:0]);
  assign en_sec = sec_row_t'(sec_cap_q[SEC_ROW_W-1:0]);
  assign en_band_idx = (NUM_BANDS > 1) ? en_rate.band : 1'b0;
  assign code_slots_used = 3'((17'(en_cfg.code_len) + 17'(SLOT_WORDS * CODE_WORD_W - 1)) >> $clog2(
      SLOT_WORDS * CODE_WORD_W
  ));

  // The first failing cause of the table is reported. The start block is
  // checked in the next cycle from the registered difference to the head, so
  // its place in the order is kept there.
  always_comb begin
    en_cause_d = CAUSE_NONE;
    if (en_sec.sec_len > SEC_LEN_W'(SEC_MAX) || en_sec.sec_len == '0) begin
      if (en_cfg.sec_en) en_cause_d = CAUSE_SEC_LEN;
    end
    if ((NUM_BANDS == 1) && (en_rate.band == BAND_L5)) en_cause_d = CAUSE_BAND;
    if (en_rate.code_rate > CODE_RATE_MAX) en_cause_d = CAUSE_CODE_RATE;
    if ((en_cfg.code_src == CODE_SRC_MEMORY)
        && ((32'(en_cfg.track_slot) + 32'(code_slots_used) > CODE_SLOTS)
            || (HAS_DATA && en_cfg.data_en
                && (32'(en_cfg.data_slot) + 32'(code_slots_used) > CODE_SLOTS))))
      en_cause_d = CAUSE_CODE_SLOT;
    if ((en_cfg.track_len == '0) || (HAS_DATA && en_cfg.data_en && (en_cfg.data_len == '0)))
      en_cause_d = CAUSE_INTEG_LEN;
    if ((en_cfg.el_spacing == '0) || (en_cfg.el_spacing > SPACING_W'(16))
        || ((NUM_ARMS > 3) && ((en_cfg.vv_spacing == '0) || (en_cfg.vv_spacing > SPACING_W'(16))
                               || (en_cfg.vv_spacing < en_cfg.el_spacing))))
      en_cause_d = CAUSE_SPACING;
    // the field width already caps the length at CODE_LEN_MAX
    if (32'(en_cfg.code_len) < CODE_LEN_MIN) en_cause_d = CAUSE_CODE_LEN;
  end

  // Start block: at most AHEAD_MAX ahead, less than HALT_LAG behind. The limits
  // are tested against the copy, the copy plus one and the copy plus two, and
  // the decision takes the head of its own cycle. The channel is then at most
  // HALT_LAG behind when it becomes IDLE, also while the head steps every
  // cycle.
  logic [NUM_BANDS-1:0][2:0] start_ok_q;
  logic [          1:0]      en_steps;
  logic                      start_ok;

  always_ff @(posedge clk) begin
    for (int b = 0; b < NUM_BANDS; b++) begin
      for (int k = 0; k < 3; k++) begin
        start_ok_q[b][k] <= (start_ahead[b] <= BLK_IDX_W'(AHEAD_MAX + k))
                            || (start_ahead[b] > BLK_IDX_W'(-HALT_LAG + k));
      end
    end
  end

  assign en_steps = 2'(head_step_q[en_band_idx]) + 2'(head_step_now[en_band_idx]);
  assign start_ok = start_ok_q[en_band_idx][en_steps];

  // ---------------------------------------------------------------------------
  // Commit target check
  // ---------------------------------------------------------------------------
  logic [BLK_IDX_W-1:0] target;
  logic                 cmt_band_idx;
  logic                 cmt_live_ok;
  logic [   WORD_W-1:0] mask_word;

  assign ch_idx       = ch_q[IDX_W-1:0];
  assign target       = shadow_cap_q[TARGET_LSB+:BLK_IDX_W];
  assign cmt_band_idx = (NUM_BANDS > 1) ? band[ch_idx] : 1'b0;
  assign cmt_live_ok  = (own[ch_idx] != OWN_INACTIVE) && !stopping[ch_idx] && !commit[ch_idx];

  // The target must be ahead of the head by less than half the block range.
  // It is tested against the copy and the copy plus one. The check keeps the
  // copy, the head of two cycles before, unless the head stepped in both of
  // the last two cycles, and then takes the head of the cycle before, so the
  // head it uses is never more than one block old. The commit is stored in
  // the cycle after the check, so the head can be at most one block past the
  // target by then. The read sequence leaves at least one cycle between the
  // last captured word and the check.
  logic [NUM_BANDS-1:0][BLK_IDX_W-1:0] target_ahead;
  logic [NUM_BANDS-1:0][          1:0] target_ok_q;
  logic                                target_ok;

  for (genvar b = 0; b < NUM_BANDS; b++) begin : g_target_ahead
    wb_blk_diff #(
        .REGISTERED(1'b0)
    ) u_target_ahead (
        .clk (clk),
        .load(1'b0),
        .blk (target),
        .head(head_q[b]),
        .diff(target_ahead[b])
    );
  end

  always_ff @(posedge clk) begin
    for (int b = 0; b < NUM_BANDS; b++) begin
      for (int k = 0; k < 2; k++) begin
        target_ok_q[b][k] <= (target_ahead[b] > BLK_IDX_W'(k))
                             && (target_ahead[b] < HALF_RANGE + BLK_IDX_W'(k));
      end
    end
  end

  assign target_ok = target_ok_q[cmt_band_idx][head_step_q[cmt_band_idx]
                                               && head_step_now[cmt_band_idx]];

  always_comb begin
    mask_word                          = shadow_cap_q[MASK_WORD*WORD_W+:WORD_W];
    mask_word[MASK_BIT+:COMMIT_MASK_W] = mask_q;
  end

  // ---------------------------------------------------------------------------
  // Sequencer
  // ---------------------------------------------------------------------------
  logic [WORD_W-1:0] status_word;

  assign status_word = {
    20'd0, cause[req_idx], 3'd0, waiting[req_idx], commit[req_idx], stopping[req_idx], own[req_idx]
  };

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q       <= REG_IDLE;
      done_q        <= 1'b0;
      word_req_q    <= 1'b0;
      enable_valid  <= 1'b0;
      disable_valid <= 1'b0;
      commit_valid  <= 1'b0;
    end else begin
      done_q        <= 1'b0;
      enable_valid  <= 1'b0;
      disable_valid <= 1'b0;
      commit_valid  <= 1'b0;

      unique case (state_q)
        REG_IDLE: begin
          if (regs.req) begin
            ch_q         <= req_ch;
            done_err_q   <= 1'b1;
            done_rdata_q <= '0;
            step_q       <= '0;
            state_q      <= REG_DONE;
            done_q       <= 1'b1;

            if (req_page_ok && req_row && req_word_ok) begin
              if (!regs.we || (req_owner_ok && req_value_ok)) begin
                word_req_q   <= 1'b1;
                word_we_q    <= regs.we;
                word_bank_q  <= req_bank;
                word_sel_q   <= req_word;
                word_wdata_q <= regs.wdata;
                state_q      <= REG_WORD;
                done_q       <= 1'b0;
              end
            end else if (req_page_ok && (req_ofs == OFS_STATUS)) begin
              done_err_q   <= 1'b0;
              done_rdata_q <= regs.we ? '0 : status_word;
            end else if (req_page_ok && (req_ofs == OFS_CMD)) begin
              if (!regs.we) begin
                done_err_q <= 1'b0;
              end else if (regs.wdata == wb_regs_pkg::CMD_DISABLE) begin
                done_err_q    <= 1'b0;
                disable_valid <= 1'b1;
                disable_ch    <= req_ch;
              end else if ((regs.wdata == wb_regs_pkg::CMD_ENABLE)
                           && (own[req_idx] == OWN_INACTIVE) && !meas_pending[req_idx]) begin
                state_q <= REG_EN_READ;
                done_q  <= 1'b0;
              end
            end else if (req_page_ok && (req_ofs == OFS_COMMIT)) begin
              if (!regs.we) begin
                done_err_q <= 1'b0;
              end else if ((regs.wdata[COMMIT_MASK_W-1:0] != '0) && (own[req_idx] != OWN_INACTIVE)
                           && !stopping[req_idx] && !commit[req_idx]) begin
                mask_q  <= regs.wdata[COMMIT_MASK_W-1:0];
                state_q <= REG_CMT_READ;
                done_q  <= 1'b0;
              end
            end
          end
        end

        REG_WORD: begin
          if (bank.ack) begin
            word_req_q   <= 1'b0;
            done_err_q   <= 1'b0;
            done_rdata_q <= word_we_q ? '0 : bank.rdata;
            done_q       <= 1'b1;
            state_q      <= REG_DONE;
          end
        end

        REG_EN_READ: begin
          if (32'(step_q) == EN_STEPS) begin
            state_q <= REG_EN_CHECK;
          end else if (!step_needed) begin
            step_q <= step_q + STEP_W'(1);
          end else if (!word_req_q) begin
            word_req_q  <= 1'b1;
            word_we_q   <= 1'b0;
            word_bank_q <= step_bank;
            word_sel_q  <= step_word;
          end else if (bank.ack) begin
            word_req_q <= 1'b0;
            step_q     <= step_q + STEP_W'(1);
            unique case (step_bank)
              BANK_CFG:  cfg_cap_q[step_word*WORD_W+:WORD_W] <= bank.rdata;
              BANK_RATE: rate_cap_q[step_word*WORD_W+:WORD_W] <= bank.rdata;
              BANK_DYN:  start_cap_q <= bank.rdata;
              default:   sec_cap_q[step_word*WORD_W+:WORD_W] <= bank.rdata;
            endcase
          end
        end

        REG_EN_CHECK: begin
          en_cause_q <= en_cause_d;
          state_q    <= REG_EN_DECIDE;
        end

        REG_EN_DECIDE: begin
          enable_valid <= 1'b1;
          enable_ch    <= ch_q;
          enable_pos   <= start_cap_q[POS_BITS-1:0];
          enable_band  <= (NUM_BANDS > 1) ? en_rate.band : BAND_L1;
          if ((en_cause_q != CAUSE_NONE) && (en_cause_q < CAUSE_START_BLK)) begin
            enable_ok    <= 1'b0;
            enable_cause <= en_cause_q;
          end else if (!start_ok) begin
            enable_ok    <= 1'b0;
            enable_cause <= CAUSE_START_BLK;
          end else if (en_cause_q != CAUSE_NONE) begin
            enable_ok    <= 1'b0;
            enable_cause <= en_cause_q;
          end else begin
            enable_ok    <= 1'b1;
            enable_cause <= CAUSE_NONE;
          end
          done_err_q <= 1'b0;
          done_q     <= 1'b1;
          state_q    <= REG_DONE;
        end

        REG_CMT_READ: begin
          if (32'(step_q) == SHADOW_WORDS) begin
            state_q <= REG_CMT_CHECK;
          end else if (!target_needed_now) begin
            step_q <= step_q + STEP_W'(1);
          end else if (!word_req_q) begin
            word_req_q  <= 1'b1;
            word_we_q   <= 1'b0;
            word_bank_q <= BANK_SHADOW;
            word_sel_q  <= WORD_SEL_W'(step_q);
          end else if (bank.ack) begin
            word_req_q                               <= 1'b0;
            step_q                                   <= step_q + STEP_W'(1);
            shadow_cap_q[32'(step_q)*WORD_W+:WORD_W] <= bank.rdata;
          end
        end

        REG_CMT_CHECK: begin
          if (cmt_live_ok && target_ok) begin
            commit_valid <= 1'b1;
            commit_ch    <= ch_q;
            word_req_q   <= 1'b1;
            word_we_q    <= 1'b1;
            word_bank_q  <= BANK_SHADOW;
            word_sel_q   <= WORD_SEL_W'(MASK_WORD);
            word_wdata_q <= mask_word;
            state_q      <= REG_CMT_WRITE;
          end else begin
            done_q  <= 1'b1;
            state_q <= REG_DONE;
          end
        end

        // The channel stays held until the mask is in the bank, so the visit
        // that applies the commit reads it.
        REG_CMT_WRITE: begin
          if (bank.ack) begin
            word_req_q <= 1'b0;
            done_err_q <= 1'b0;
            done_q     <= 1'b1;
            state_q    <= REG_DONE;
          end
        end

        REG_DONE: state_q <= REG_IDLE;

        default: state_q <= REG_IDLE;
      endcase
    end
  end

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------
  assign regs.done = done_q;
  assign regs.err = done_err_q;
  assign regs.rdata = done_rdata_q;

  assign bank.req = word_req_q;
  assign bank.we = word_we_q;
  assign bank.bank_sel = word_bank_q;
  assign bank.ch = ch_q;
  assign bank.word = word_sel_q;
  assign bank.wdata = word_wdata_q;

  // No visit of the channel starts from the target read until the mask is in
  // the bank, so the dump at the target always sees the commit.
  assign hold_valid    = (state_q == REG_CMT_READ) || (state_q == REG_CMT_CHECK)
                         || (state_q == REG_CMT_WRITE);
  assign hold_ch = ch_q;

endmodule
