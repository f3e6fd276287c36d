// =============================================================================
// wb_acq_regs.sv : acquisition registers, START checks and state
// =============================================================================
module wb_acq_regs
  import wb_pkg::*;
  import wb_regs_pkg::*;
  import wb_acq_pkg::*;
#(
    parameter int NUM_BANDS  = 2,
    parameter int CODE_SLOTS = 36
) (
    input  logic                            clk,
    input  logic                            rst_n,
           wb_reg_if.slave                  regs,
    input  logic           [ BLK_IDX_W-1:0] head,
    input  logic           [ NUM_BANDS-1:0] snap_complete,
    input  logic                            capture_done,
    input  logic                            capture_gap,
    input  logic                            capture_overflow,
    input  logic                            search_done,
    input  logic           [     POW_W-1:0] peak_power,
    input  logic           [     BIN_W-1:0] peak_bin,
    input  logic           [     HYP_W-1:0] peak_hyp,
    input  logic           [     POW_W-1:0] second_power,
    input  logic           [     BIN_W-1:0] second_bin,
    input  logic           [     HYP_W-1:0] second_hyp,
    input  logic           [     SUM_W-1:0] power_sum,
    output logic                            start,
    output logic                            abort,
    output logic                            start_q,
    output logic                            abort_q,
    output acq_state_e                      state,
    output logic           [ MAX_BANDS-1:0] capture_bands,
    output band_e                           search_band,
    output logic                            data_sel,
    output logic           [ BLK_IDX_W-1:0] start_blk,
    output logic           [    FRAC_W-1:0] code_rate,
    output logic           [  PERIOD_W-1:0] hyp_start,
    output logic           [    STEP_W-1:0] hyp_step,
    output logic           [     HYP_W-1:0] hyp_count,
    output logic           [    FREQ_W-1:0] dopp_start,
    output logic           [    FREQ_W-1:0] dopp_step,
    output logic           [     BIN_W-1:0] dopp_count,
    output logic           [ COH_LEN_W-1:0] coh_len,
    output logic           [  NONCOH_W-1:0] noncoh,
    output logic           [WIN_CODE_W-1:0] win_code,
    output logic           [WIN_BINS_W-1:0] win_bins,
    output logic           [  PERIOD_W-1:0] period,
    output cfg_row_t                        code_cfg,
    output logic           [    CHIP_W-1:0] code_len,
    output logic                            boc_en,
    output logic                            ev_acq,
    output logic                            ev_acq_error
);

  localparam int OFS_W = 14;
  localparam int CTRL_W = 4;
  localparam int KN_W = NONCOH_W + COH_LEN_W;
  localparam int SPAN_W = HYP_W + STEP_W;
  localparam int CODE_ROW_W = CODE_WORDS * 32;
  localparam int SLOT_USE_W = SLOT_W + 2;
  localparam int AHEAD_W = BLK_IDX_W / 2;
  localparam int CONFIG_W = FRAC_W + 2 * PERIOD_W + STEP_W + HYP_W + 2 * FREQ_W + BIN_W + COH_LEN_W
                            + NONCOH_W + WIN_CODE_W + WIN_BINS_W;
  localparam logic [AHEAD_W-1:0] START_AHEAD_MAX = AHEAD_W'(FUTURE_LIMIT);

  typedef enum logic [1:0] {
    BUS_IDLE  = 2'd0,
    BUS_EVAL  = 2'd1,
    BUS_CHECK = 2'd2,
    BUS_RESP  = 2'd3
  } bus_state_e;

  // ===========================================================================
  // Configuration registers
  // ===========================================================================
  logic       [    CTRL_W-1:0] ctrl_q;
  logic       [CODE_ROW_W-1:0] code_row_q;
  acq_cause_e                  cause_q;
  logic       [  CYCLES_W-1:0] cycles_q;
  acq_state_e                  state_q;
  logic       [    FRAC_W-1:0] code_rate_q;
  logic       [  PERIOD_W-1:0] hyp_start_q;
  logic       [    STEP_W-1:0] hyp_step_q;
  logic       [     HYP_W-1:0] hyp_count_q;
  logic       [    FREQ_W-1:0] dopp_start_q;
  logic       [    FREQ_W-1:0] dopp_step_q;
  logic       [     BIN_W-1:0] dopp_count_q;
  logic       [ COH_LEN_W-1:0] coh_len_q;
  logic       [  NONCOH_W-1:0] noncoh_q;
  logic       [WIN_CODE_W-1:0] win_code_q;
  logic       [WIN_BINS_W-1:0] win_bins_q;
  logic       [  PERIOD_W-1:0] period_q;

  assign capture_bands = ctrl_q[1:0];
  assign search_band   = band_e'(ctrl_q[2]);
  assign data_sel      = ctrl_q[3];
  assign code_cfg      = code_row_q[CFG_ROW_W-1:0];

  // ===========================================================================
  // Bus access, three cycles to the response
  // ===========================================================================
  bus_state_e              bus_state;
  logic       [ OFS_W-1:0] ofs_q;
  logic                    we_q;
  logic       [      31:0] wdata_q;
  logic       [  KN_W-1:0] kn_q;
  logic       [SPAN_W-1:0] span_q;
  logic                    busy;
  logic                    is_config;
  logic                    is_code;
  logic                    is_result;
  logic                    is_known;
  logic                    start_ok;
  logic                    write_ok;
  logic                    write_ok_q;
  logic                    cmd_start_q;
  logic                    cmd_abort_q;
  logic       [      31:0] read_value;

  assign busy = (state_q == ACQ_CAPTURING) || (state_q == ACQ_SEARCHING);

  assign is_code = (ofs_q >= ACQ_CODE) && (ofs_q < ACQ_CODE + OFS_W'(4 * CODE_WORDS));
  assign is_config = ((ofs_q >= ACQ_CTRL) && (ofs_q <= ACQ_PERIOD)) || is_code;
  assign is_result = (ofs_q >= ACQ_PEAK_POWER_LO) && (ofs_q <= ACQ_CYCLES);
  assign is_known = (ofs_q[1:0] == 2'b00) && ((ofs_q <= ACQ_PERIOD) || is_code || is_result);

  // ---------------------------------------------------------------------------
  // START checks
  // ---------------------------------------------------------------------------
  logic                  shape_ok;
  logic                  hyp_ok;
  logic                  code_ok;
  logic                  band_ok;
  logic                  capture_ok;
  logic                  snapshot_ok;
  logic [ BLK_IDX_W-1:0] ahead;
  logic                  ahead_ok;
  logic [SLOT_USE_W-1:0] slot_end;
  logic [    SLOT_W-1:0] slot_first;
  logic                  search_captured;
  logic                  search_held;

  assign shape_ok = (hyp_count_q != '0) && (dopp_count_q != '0) && (noncoh_q != '0)
                    && (coh_len_q >= COH_LEN_W'(ACQ_COH_MIN)) && (kn_q <= KN_W'(SNAP_BLOCKS));

  assign hyp_ok = (hyp_step_q >= STEP_W'(1)) && (hyp_step_q <= STEP_W'(ACQ_STEP_MAX))
                  && (period_q != '0) && (hyp_start_q < period_q) && (span_q < SPAN_W'(period_q));

  assign slot_first = data_sel ? code_cfg.data_slot : code_cfg.track_slot;
  assign slot_end = SLOT_USE_W'(slot_first)
                    + SLOT_USE_W'((code_cfg.code_len + CHIP_W'(SLOT_CHIPS - 1)) >> 12);
  assign code_ok = (code_cfg.code_len >= CHIP_W'(CODE_LEN_MIN))
                   && (code_cfg.code_len <= CHIP_W'(ACQ_CODE_CHIPS))
                   && ((code_cfg.code_src == CODE_SRC_LFSR) || (slot_end <= SLOT_USE_W'(CODE_SLOTS)))
                   && (code_rate_q <= CODE_RATE_MAX);

  assign band_ok = (NUM_BANDS > 1) || (!capture_bands[BAND_L5] && (search_band == BAND_L1));

  // START_BLK - head in two halves, a cycle ahead of the check
  wb_blk_diff #(
      .REGISTERED(1'b1)
  ) u_ahead (
      .clk (clk),
      .load(1'b1),
      .blk (start_blk),
      .head(head),
      .diff(ahead)
  );

  assign ahead_ok = (ahead[BLK_IDX_W-1:AHEAD_W] == '0) && (ahead[AHEAD_W-1:0] != '0)
                    && (ahead[AHEAD_W-1:0] <= START_AHEAD_MAX);
  assign capture_ok = (capture_bands == '0) || ahead_ok;

  // The search band must be captured now or hold a complete snapshot.
  assign search_captured = capture_bands[search_band];
  assign search_held = (NUM_BANDS > 1) ? snap_complete[search_band] : snap_complete[0];
  assign snapshot_ok = search_captured || search_held;

  assign start_ok = shape_ok && hyp_ok && code_ok && band_ok && capture_ok && snapshot_ok && !busy;

  // ---------------------------------------------------------------------------
  // Write decision
  // ---------------------------------------------------------------------------
  always_comb begin
    write_ok = 1'b1;
    if (!is_known) begin
      write_ok = 1'b0;
    end else if (ofs_q == ACQ_CMD) begin
      if (wdata_q == ACQ_START) write_ok = start_ok;
      else write_ok = (wdata_q == ACQ_ABORT);
    end else if (is_config) begin
      write_ok = !busy;
    end
  end

  // ---------------------------------------------------------------------------
  // Read data
  // ---------------------------------------------------------------------------
  always_comb begin
    read_value = '0;
    if (is_code) begin
      read_value = code_row_q[32*ofs_q[4:2]+:32];
    end else begin
      case (ofs_q)
        ACQ_STATUS:          read_value = 32'({cause_q, 1'b0, state_q});
        ACQ_CTRL:            read_value = 32'(ctrl_q);
        ACQ_START_BLK:       read_value = start_blk;
        ACQ_CODE_RATE:       read_value = code_rate_q;
        ACQ_HYP_START:       read_value = 32'(hyp_start_q);
        ACQ_HYP_STEP:        read_value = 32'(hyp_step_q);
        ACQ_HYP_COUNT:       read_value = 32'(hyp_count_q);
        ACQ_DOPP_START:      read_value = dopp_start_q;
        ACQ_DOPP_STEP:       read_value = dopp_step_q;
        ACQ_DOPP_COUNT:      read_value = 32'(dopp_count_q);
        ACQ_COH_LEN:         read_value = 32'(coh_len_q);
        ACQ_NONCOH:          read_value = 32'(noncoh_q);
        ACQ_WINDOW:          read_value = 32'({win_bins_q, win_code_q});
        ACQ_PERIOD:          read_value = 32'(period_q);
        ACQ_PEAK_POWER_LO:   read_value = peak_power[31:0];
        ACQ_PEAK_POWER_HI:   read_value = 32'(peak_power[POW_W-1:32]);
        ACQ_PEAK_BIN:        read_value = 32'(peak_bin);
        ACQ_PEAK_HYP:        read_value = 32'(peak_hyp);
        ACQ_SECOND_POWER_LO: read_value = second_power[31:0];
        ACQ_SECOND_POWER_HI: read_value = 32'(second_power[POW_W-1:32]);
        ACQ_SECOND_BIN:      read_value = 32'(second_bin);
        ACQ_SECOND_HYP:      read_value = 32'(second_hyp);
        ACQ_SUM_LO:          read_value = power_sum[31:0];
        ACQ_SUM_HI:          read_value = 32'(power_sum[SUM_W-1:32]);
        ACQ_CYCLES:          read_value = cycles_q;
        default:             read_value = '0;
      endcase
    end
  end

  // ---------------------------------------------------------------------------
  // Bus sequence
  // ---------------------------------------------------------------------------
  logic do_write;
  logic do_start;
  logic do_abort;

  // The checks settle in EVAL, so CHECK acts on registered decisions only.
  always_ff @(posedge clk) begin
    write_ok_q  <= write_ok;
    cmd_start_q <= (ofs_q == ACQ_CMD) && (wdata_q == ACQ_START);
    cmd_abort_q <= (ofs_q == ACQ_CMD) && (wdata_q == ACQ_ABORT) && busy;
  end

  assign do_write = (bus_state == BUS_CHECK) && we_q && write_ok_q;
  assign do_start = do_write && cmd_start_q;
  assign do_abort = do_write && cmd_abort_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bus_state  <= BUS_IDLE;
      regs.done  <= 1'b0;
      regs.err   <= 1'b0;
      regs.rdata <= '0;
    end else begin
      regs.done <= 1'b0;
      regs.err  <= 1'b0;
      case (bus_state)
        BUS_IDLE: begin
          if (regs.req) bus_state <= BUS_EVAL;
        end
        BUS_EVAL: begin
          bus_state <= BUS_CHECK;
        end
        BUS_CHECK: begin
          bus_state  <= BUS_RESP;
          regs.done  <= 1'b1;
          regs.err   <= we_q ? !write_ok_q : !is_known;
          regs.rdata <= (we_q || !is_known) ? '0 : read_value;
        end
        default: begin
          bus_state <= BUS_IDLE;
        end
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (bus_state == BUS_IDLE) begin
      ofs_q   <= regs.addr[OFS_W-1:0];
      we_q    <= regs.we;
      wdata_q <= regs.wdata;
    end
  end

  // products for the START checks, two stages ahead of the compare
  logic [HYP_W-1:0] hyp_last_q;

  always_ff @(posedge clk) begin
    hyp_last_q <= hyp_count_q - HYP_W'(1);
    kn_q       <= noncoh_q * coh_len_q;
    span_q     <= SPAN_W'(hyp_last_q) * SPAN_W'(hyp_step_q);
  end

  // ===========================================================================
  // Register writes
  // ===========================================================================
  logic [CODE_ROW_W-1:0] code_row_next;
  logic [    FRAC_W-1:0] code_rate_next;
  logic [  PERIOD_W-1:0] hyp_start_next;
  logic [    STEP_W-1:0] hyp_step_next;
  logic [     HYP_W-1:0] hyp_count_next;
  logic [    FREQ_W-1:0] dopp_start_next;
  logic [    FREQ_W-1:0] dopp_step_next;
  logic [     BIN_W-1:0] dopp_count_next;
  logic [ COH_LEN_W-1:0] coh_len_next;
  logic [  NONCOH_W-1:0] noncoh_next;
  logic [WIN_CODE_W-1:0] win_code_next;
  logic [WIN_BINS_W-1:0] win_bins_next;
  logic [  PERIOD_W-1:0] period_next;

  always_comb begin
    code_row_next   = code_row_q;
    code_rate_next  = code_rate_q;
    hyp_start_next  = hyp_start_q;
    hyp_step_next   = hyp_step_q;
    hyp_count_next  = hyp_count_q;
    dopp_start_next = dopp_start_q;
    dopp_step_next  = dopp_step_q;
    dopp_count_next = dopp_count_q;
    coh_len_next    = coh_len_q;
    noncoh_next     = noncoh_q;
    win_code_next   = win_code_q;
    win_bins_next   = win_bins_q;
    period_next     = period_q;
    if (!rst_n) begin
      code_row_next   = '0;
      code_rate_next  = '0;
      hyp_start_next  = '0;
      hyp_step_next   = '0;
      hyp_count_next  = '0;
      dopp_start_next = '0;
      dopp_step_next  = '0;
      dopp_count_next = '0;
      coh_len_next    = '0;
      noncoh_next     = '0;
      win_code_next   = '0;
      win_bins_next   = '0;
      period_next     = '0;
    end else if (do_write && is_config) begin
      if (is_code) begin
        code_row_next[32*ofs_q[4:2]+:32] = wdata_q;
        code_row_next[CODE_ROW_W-1:CFG_ROW_W] = '0;
      end
      case (ofs_q)
        ACQ_CODE_RATE:  code_rate_next = wdata_q;
        ACQ_HYP_START:  hyp_start_next = wdata_q[PERIOD_W-1:0];
        ACQ_HYP_STEP:   hyp_step_next = wdata_q[STEP_W-1:0];
        ACQ_HYP_COUNT:  hyp_count_next = wdata_q[HYP_W-1:0];
        ACQ_DOPP_START: dopp_start_next = wdata_q;
        ACQ_DOPP_STEP:  dopp_step_next = wdata_q;
        ACQ_DOPP_COUNT: dopp_count_next = wdata_q[BIN_W-1:0];
        ACQ_COH_LEN:    coh_len_next = wdata_q[COH_LEN_W-1:0];
        ACQ_NONCOH:     noncoh_next = wdata_q[NONCOH_W-1:0];
        ACQ_WINDOW: begin
          win_code_next = wdata_q[WIN_CODE_W-1:0];
          win_bins_next = wdata_q[16+:WIN_BINS_W];
        end
        ACQ_PERIOD:     period_next = wdata_q[PERIOD_W-1:0];
        default:        ;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    code_row_q   <= code_row_next;
    code_rate_q  <= code_rate_next;
    hyp_start_q  <= hyp_start_next;
    hyp_step_q   <= hyp_step_next;
    hyp_count_q  <= hyp_count_next;
    dopp_start_q <= dopp_start_next;
    dopp_step_q  <= dopp_step_next;
    dopp_count_q <= dopp_count_next;
    coh_len_q    <= coh_len_next;
    noncoh_q     <= noncoh_next;
    win_code_q   <= win_code_next;
    win_bins_q   <= win_bins_next;
    period_q     <= period_next;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ctrl_q    <= '0;
      start_blk <= '0;
    end else if (do_write && is_config) begin
      case (ofs_q)
        ACQ_CTRL:      ctrl_q <= wdata_q[CTRL_W-1:0];
        ACQ_START_BLK: start_blk <= wdata_q;
        default:       ;
      endcase
    end
  end

  // ===========================================================================
  // Unit state
  // ===========================================================================
  acq_state_e state_next;

  always_comb begin
    state_next = state_q;
    if (!rst_n) begin
      state_next = ACQ_IDLE;
    end else if (do_start) begin
      state_next = (capture_bands != '0) ? ACQ_CAPTURING : ACQ_SEARCHING;
    end else if (do_abort) begin
      state_next = ACQ_IDLE;
    end else if (state_q == ACQ_CAPTURING) begin
      if (capture_gap || capture_overflow) state_next = ACQ_ERROR;
      else if (capture_done) state_next = ACQ_SEARCHING;
    end else if ((state_q == ACQ_SEARCHING) && search_done) begin
      state_next = ACQ_DONE;
    end
  end

  always_ff @(posedge clk) begin
    state_q <= state_next;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cause_q      <= ACQ_CAUSE_NONE;
      cycles_q     <= '0;
      ev_acq       <= 1'b0;
      ev_acq_error <= 1'b0;
    end else begin
      ev_acq       <= 1'b0;
      ev_acq_error <= 1'b0;
      if (busy) cycles_q <= cycles_q + CYCLES_W'(1);

      if (do_start) begin
        cause_q  <= ACQ_CAUSE_NONE;
        cycles_q <= '0;
      end else if (!do_abort && (state_q == ACQ_CAPTURING)) begin
        if (capture_gap || capture_overflow) begin
          cause_q      <= capture_gap ? ACQ_CAUSE_GAP : ACQ_CAUSE_OVERFLOW;
          ev_acq_error <= 1'b1;
        end
      end else if (!do_abort && (state_q == ACQ_SEARCHING) && search_done) begin
        ev_acq <= 1'b1;
      end
    end
  end

  assign start = do_start;
  assign abort = do_abort;

  // ===========================================================================
  // Ports to the other acquisition blocks
  // ===========================================================================
  // The state, the configuration and the command strobes leave from copies
  // loaded with the same next state as the registers that the read-back, the
  // checks and the code fill use. The command strobes are decoded a cycle
  // ahead from the EVAL decisions, so they rise in the cycle that the command
  // takes effect.
  logic                          start_next;
  logic                          abort_next;
  logic [$bits(acq_state_e)-1:0] state_port;

  assign start_next = rst_n && (bus_state == BUS_EVAL) && we_q && write_ok
                      && (ofs_q == ACQ_CMD) && (wdata_q == ACQ_START);
  assign abort_next = rst_n && (bus_state == BUS_EVAL) && we_q && write_ok
                      && (ofs_q == ACQ_CMD) && (wdata_q == ACQ_ABORT) && busy;

  wb_port_reg #(
      .WIDTH     (2),
      .HAS_ENABLE(1'b0)
  ) u_command (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (1'b1),
      .d    ({start_next, abort_next}),
      .q    ({start_q, abort_q})
  );

  wb_port_reg #(
      .WIDTH      ($bits(acq_state_e)),
      .RESET_VALUE(ACQ_IDLE),
      .HAS_ENABLE (1'b0)
  ) u_state (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (1'b1),
      .d    (state_next),
      .q    (state_port)
  );

  assign state = acq_state_e'(state_port);

  // the other blocks take the code length and the BOC flag only
  // verilator lint_off UNUSEDSIGNAL
  cfg_row_t code_cfg_next;
  // verilator lint_on UNUSEDSIGNAL

  assign code_cfg_next = code_row_next[CFG_ROW_W-1:0];

  wb_port_reg #(
      .WIDTH     (CHIP_W + 1),
      .HAS_ENABLE(1'b0)
  ) u_code_cfg (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (1'b1),
      .d    ({code_cfg_next.code_len, code_cfg_next.boc_en}),
      .q    ({code_len, boc_en})
  );

  logic [CONFIG_W-1:0] config_next;
  logic [CONFIG_W-1:0] config_port;

  assign config_next = {
    code_rate_next,
    hyp_start_next,
    hyp_step_next,
    hyp_count_next,
    dopp_start_next,
    dopp_step_next,
    dopp_count_next,
    coh_len_next,
    noncoh_next,
    win_code_next,
    win_bins_next,
    period_next
  };

  wb_port_reg #(
      .WIDTH     (CONFIG_W),
      .HAS_ENABLE(1'b0)
  ) u_config (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (1'b1),
      .d    (config_next),
      .q    (config_port)
  );

  assign {
    code_rate,
    hyp_start,
    hyp_step,
    hyp_count,
    dopp_start,
    dopp_step,
    dopp_count,
    coh_len,
    noncoh,
    win_code,
    win_bins,
    period
  } = config_port;

endmodule
