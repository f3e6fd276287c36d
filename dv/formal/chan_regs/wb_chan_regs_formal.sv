// =============================================================================
// wb_chan_regs_formal.sv : head age of the enable and commit checks
// =============================================================================
module wb_chan_regs_formal
  import wb_pkg::*;
#(
    parameter  int NUM_CHANNELS = 4,
    // bank word grant within this many cycles, as the wait-state table allows
    parameter  int ACK_MAX      = 14,
    // a block lasts at least eight adc_clk cycles of two clk cycles each; 1
    // lets the head step every cycle, as while the FIFO drains a backlog
    parameter  int STEP_MIN     = 16,
    localparam int IDX_W        = $clog2(NUM_CHANNELS)
) (
    input logic clk,

    // host
    input logic               any_req,
    input logic               any_we,
    input logic [HADDR_W-1:0] any_addr,
    input logic [       31:0] any_wdata,

    // banks
    input logic        any_ack,
    input logic [31:0] any_rdata,

    // time base and channel status
    input logic                           head_step,
    input own_state_e  [NUM_CHANNELS-1:0] any_own,
    input logic        [NUM_CHANNELS-1:0] any_stopping,
    input logic        [NUM_CHANNELS-1:0] any_meas_pending,
    input logic        [NUM_CHANNELS-1:0] any_commit,
    input logic        [NUM_CHANNELS-1:0] any_waiting,
    input chan_cause_e [NUM_CHANNELS-1:0] any_cause,
    input band_e       [NUM_CHANNELS-1:0] any_band
);

  // ---------------------------------------------------------------------------
  // Reset
  // ---------------------------------------------------------------------------
  logic rst_n = 1'b0;

  always_ff @(posedge clk) rst_n <= 1'b1;

  // ---------------------------------------------------------------------------
  // Design under proof
  // ---------------------------------------------------------------------------
  wb_reg_if regs ();
  wb_bank_word_if bank ();

  logic        [BLK_IDX_W-1:0] head;
  logic                        enable_valid;
  logic        [     CH_W-1:0] enable_ch;
  logic                        enable_ok;
  chan_cause_e                 enable_cause;
  logic        [    POS_W-1:0] enable_pos;
  band_e                       enable_band;
  logic                        disable_valid;
  logic        [     CH_W-1:0] disable_ch;
  logic                        commit_valid;
  logic        [     CH_W-1:0] commit_ch;
  logic                        hold_valid;
  logic        [     CH_W-1:0] hold_ch;

  wb_chan_regs #(
      .NUM_CHANNELS(NUM_CHANNELS),
      .NUM_ARMS    (3),
      .NUM_BANDS   (1),
      .CODE_SLOTS  (16)
  ) u_regs (
      .clk          (clk),
      .rst_n        (rst_n),
      .regs         (regs.slave),
      .bank         (bank.master),
      .head         (head),
      .own          (any_own),
      .stopping     (any_stopping),
      .meas_pending (any_meas_pending),
      .commit       (any_commit),
      .waiting      (any_waiting),
      .cause        (any_cause),
      .band         (any_band),
      .enable_valid (enable_valid),
      .enable_ch    (enable_ch),
      .enable_ok    (enable_ok),
      .enable_cause (enable_cause),
      .enable_pos   (enable_pos),
      .enable_band  (enable_band),
      .disable_valid(disable_valid),
      .disable_ch   (disable_ch),
      .commit_valid (commit_valid),
      .commit_ch    (commit_ch),
      .hold_valid   (hold_valid),
      .hold_ch      (hold_ch)
  );

  // ---------------------------------------------------------------------------
  // Host: one access at a time
  // ---------------------------------------------------------------------------
  logic busy_q;

  always_ff @(posedge clk) begin
    if (!rst_n) busy_q <= 1'b0;
    else if (regs.req) busy_q <= 1'b1;
    else if (regs.done) busy_q <= 1'b0;
  end

  assign regs.req   = rst_n && any_req && !busy_q;
  assign regs.we    = any_we;
  assign regs.addr  = any_addr;
  assign regs.wdata = any_wdata;

  // ---------------------------------------------------------------------------
  // Banks: a word is granted within ACK_MAX cycles
  // ---------------------------------------------------------------------------
  logic [4:0] wait_q;

  always_ff @(posedge clk) begin
    if (!rst_n || !bank.req || bank.ack) wait_q <= '0;
    else wait_q <= wait_q + 1'b1;
  end

  assign bank.ack   = bank.req && (any_ack || (wait_q >= 5'(ACK_MAX - 1)));
  assign bank.rdata = any_rdata;

  // ---------------------------------------------------------------------------
  // Head: one step in STEP_MIN cycles at most
  // ---------------------------------------------------------------------------
  logic [4:0] since_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head    <= '0;
      since_q <= '0;
    end else if (head_step && (since_q >= 5'(STEP_MIN - 1))) begin
      head    <= head + 1'b1;
      since_q <= '0;
    end else if (since_q != '1) begin
      since_q <= since_q + 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Outcome against the head at the decision
  // ---------------------------------------------------------------------------
  // The enable decides its start block check in REG_EN_DECIDE and the commit
  // its target check in REG_CMT_CHECK, both against the head of that cycle.
  localparam logic [3:0] EN_DECIDE = 4'd4;
  localparam logic [3:0] CMT_CHECK = 4'd6;

  logic [BLK_IDX_W-1:0] start_ahead;
  logic [BLK_IDX_W-1:0] target_ahead;

  assign start_ahead  = u_regs.start_cap_q - head;
  assign target_ahead = u_regs.target - head;

  always_comb begin
    if (rst_n && (u_regs.state_q == EN_DECIDE)) begin
      // H - 495 to H + 2,047 accepted
      if ((start_ahead <= BLK_IDX_W'(FUTURE_LIMIT - 1))
          || (start_ahead >= BLK_IDX_W'(-(OVERRUN_LAG - 1))))
        assert (u_regs.start_ok);
      // below H - 496 or above H + 2,048 refused
      if ((start_ahead > BLK_IDX_W'(FUTURE_LIMIT)) && (start_ahead < BLK_IDX_W'(-OVERRUN_LAG)))
        assert (!u_regs.start_ok);
    end
    if (rst_n && (u_regs.state_q == CMT_CHECK)) begin
      // H + 1 to H + 2^31 - 2 accepted, H - 1 and behind refused
      if ((target_ahead >= BLK_IDX_W'(1)) && (target_ahead <= BLK_IDX_W'(32'h7FFF_FFFE)))
        assert (u_regs.target_ok);
      if (target_ahead[BLK_IDX_W-1]) assert (!u_regs.target_ok);
    end
  end

  // At the store the target is at most one block behind the head, and an
  // enabled start block at most OVERRUN_LAG blocks behind it.
`ifdef PROVE_STORED
  always_comb begin
    if (rst_n && commit_valid) assert (target_ahead + 1'b1 <= BLK_IDX_W'(32'h8000_0000));
    if (rst_n && enable_valid && enable_ok)
      assert ((start_ahead <= BLK_IDX_W'(FUTURE_LIMIT))
              || (start_ahead >= BLK_IDX_W'(-OVERRUN_LAG)));
  end
`endif

  // ---------------------------------------------------------------------------
  // Reachability
  // ---------------------------------------------------------------------------
`ifdef COVER_CHAN_REGS
  always_comb begin
    if (rst_n) begin
      cover (enable_valid && enable_ok && (start_ahead == BLK_IDX_W'(FUTURE_LIMIT)));
      cover (enable_valid && !enable_ok && (enable_cause == CAUSE_START_BLK));
      cover (commit_valid && (target_ahead == '0));
    end
  end

  // the stores at the edge of their rule, reached only while the head steps
  // every cycle
  if (STEP_MIN == 1) begin : g_drain_cover
    always_comb begin
      if (rst_n) begin
        cover (commit_valid && (target_ahead == '1));
        cover (enable_valid && enable_ok && (start_ahead == BLK_IDX_W'(-OVERRUN_LAG)));
      end
    end
  end
`endif

endmodule
