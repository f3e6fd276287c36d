// =============================================================================
// wb_state_banks.sv : channel state banks and host word access
// =============================================================================
module wb_state_banks
  import wb_pkg::*;
#(
    parameter int NUM_ARMS = 6,
    parameter int DEPTH    = 64
) (
    input logic clk,
    input logic rst_n,

    // engine side, from the visit pipeline
    wb_bank_if.bank eng_cfg,
    wb_bank_if.bank eng_rate,
    wb_bank_if.bank eng_dyn,
    wb_bank_if.bank eng_shadow,
    wb_bank_if.bank eng_loop,
    wb_bank_if.bank eng_sec,

    // loop assist
    wb_bank_if.bank loop_rate,
    wb_bank_if.bank loop_row,

    // host words
    wb_bank_word_if.bank host
);

  localparam int ACC_ROW_W = acc_row_w(NUM_ARMS);
  localparam int STORE_W = dyn_store_w(NUM_ARMS);
  localparam int STORE_ROW_W = STORE_W + ACC_ROW_W;
  localparam int DYN_ACC_W = DYN_ROW_W + ACC_ROW_W;
  localparam int MAX_W = DYN_ACC_W;
  localparam int PAD_W = 32 * ((MAX_W + 31) / 32);
  localparam int WORD_W = 32;

  typedef enum logic [2:0] {
    HOST_IDLE  = 3'd0,
    HOST_READ  = 3'd1,
    HOST_DATA  = 3'd2,
    HOST_WRITE = 3'd3,
    HOST_DONE  = 3'd4
  } host_state_e;

  host_state_e                    host_state_q;
  logic        [       MAX_W-1:0] host_row_q;
  logic                           host_want;
  logic                           host_write;
  logic        [   NUM_BANKS-1:0] host_gnt;
  logic                           host_gnt_sel;
  logic        [       PAD_W-1:0] row_sel;
  // padding of the last word is dropped on the write
  /* verilator lint_off UNUSEDSIGNAL */
  logic        [       PAD_W-1:0] row_new;
  /* verilator lint_on UNUSEDSIGNAL */

  logic        [   CFG_ROW_W-1:0] cfg_rdata;
  logic        [  RATE_ROW_W-1:0] rate_rdata;
  logic        [ STORE_ROW_W-1:0] dyn_rdata;
  logic        [   DYN_ACC_W-1:0] dyn_host_rdata;
  logic        [ STORE_ROW_W-1:0] dyn_host_wdata;
  logic        [SHADOW_ROW_W-1:0] shadow_rdata;
  logic        [  LOOP_ROW_W-1:0] loop_rdata;
  logic        [   SEC_ROW_W-1:0] sec_rdata;

  assign host_want  = (host_state_q == HOST_READ) || (host_state_q == HOST_WRITE);
  assign host_write = (host_state_q == HOST_WRITE);

  // ---------------------------------------------------------------------------
  // Banks
  // ---------------------------------------------------------------------------
  // Only the rate and loop banks have a loop assist port, so the others leave
  // its grant outputs open.
  /* verilator lint_off PINCONNECTEMPTY */
  wb_state_bank #(
      .WIDTH(CFG_ROW_W),
      .DEPTH(DEPTH),
      .MACRO("fakeram7_64x256")
  ) u_cfg (
      .clk        (clk),
      .rst_n      (rst_n),
      .eng_req    (eng_cfg.req),
      .eng_we     (eng_cfg.we),
      .eng_ch     (eng_cfg.ch),
      .eng_wdata  (eng_cfg.wdata),
      .eng_rvalid (eng_cfg.rvalid),
      .loop_req   (1'b0),
      .loop_we    (1'b0),
      .loop_ch    ('0),
      .loop_wdata ('0),
      .loop_gnt   (),
      .loop_rvalid(),
      .host_req   (host_want && (host.bank_sel == BANK_CFG)),
      .host_we    (host_write),
      .host_ch    (host.ch),
      .host_wdata (host_row_q[CFG_ROW_W-1:0]),
      .host_gnt   (host_gnt[BANK_CFG]),
      .rdata      (cfg_rdata)
  );

  wb_state_bank #(
      .WIDTH(RATE_ROW_W),
      .DEPTH(DEPTH),
      .MACRO("fakeram7_64x25")
  ) u_rate (
      .clk        (clk),
      .rst_n      (rst_n),
      .eng_req    (eng_rate.req),
      .eng_we     (eng_rate.we),
      .eng_ch     (eng_rate.ch),
      .eng_wdata  (eng_rate.wdata),
      .eng_rvalid (eng_rate.rvalid),
      .loop_req   (loop_rate.req),
      .loop_we    (loop_rate.we),
      .loop_ch    (loop_rate.ch),
      .loop_wdata (loop_rate.wdata),
      .loop_gnt   (loop_rate.gnt),
      .loop_rvalid(loop_rate.rvalid),
      .host_req   (host_want && (host.bank_sel == BANK_RATE)),
      .host_we    (host_write),
      .host_ch    (host.ch),
      .host_wdata (host_row_q[RATE_ROW_W-1:0]),
      .host_gnt   (host_gnt[BANK_RATE]),
      .rdata      (rate_rdata)
  );

  wb_state_bank #(
      .WIDTH(STORE_ROW_W),
      .DEPTH(DEPTH),
      .MACRO("fakeram7_64x256")
  ) u_dyn (
      .clk        (clk),
      .rst_n      (rst_n),
      .eng_req    (eng_dyn.req),
      .eng_we     (eng_dyn.we),
      .eng_ch     (eng_dyn.ch),
      .eng_wdata  (eng_dyn.wdata),
      .eng_rvalid (eng_dyn.rvalid),
      .loop_req   (1'b0),
      .loop_we    (1'b0),
      .loop_ch    ('0),
      .loop_wdata ('0),
      .loop_gnt   (),
      .loop_rvalid(),
      .host_req   (host_want && (host.bank_sel == BANK_DYN)),
      .host_we    (host_write),
      .host_ch    (host.ch),
      .host_wdata (dyn_host_wdata),
      .host_gnt   (host_gnt[BANK_DYN]),
      .rdata      (dyn_rdata)
  );

  wb_state_bank #(
      .WIDTH(SHADOW_ROW_W),
      .DEPTH(DEPTH),
      .MACRO("fakeram7_64x256")
  ) u_shadow (
      .clk        (clk),
      .rst_n      (rst_n),
      .eng_req    (eng_shadow.req),
      .eng_we     (eng_shadow.we),
      .eng_ch     (eng_shadow.ch),
      .eng_wdata  (eng_shadow.wdata),
      .eng_rvalid (eng_shadow.rvalid),
      .loop_req   (1'b0),
      .loop_we    (1'b0),
      .loop_ch    ('0),
      .loop_wdata ('0),
      .loop_gnt   (),
      .loop_rvalid(),
      .host_req   (host_want && (host.bank_sel == BANK_SHADOW)),
      .host_we    (host_write),
      .host_ch    (host.ch),
      .host_wdata (host_row_q[SHADOW_ROW_W-1:0]),
      .host_gnt   (host_gnt[BANK_SHADOW]),
      .rdata      (shadow_rdata)
  );

  wb_state_bank #(
      .WIDTH(LOOP_ROW_W),
      .DEPTH(DEPTH),
      .MACRO("fakeram7_64x256")
  ) u_loop (
      .clk        (clk),
      .rst_n      (rst_n),
      .eng_req    (eng_loop.req),
      .eng_we     (eng_loop.we),
      .eng_ch     (eng_loop.ch),
      .eng_wdata  (eng_loop.wdata),
      .eng_rvalid (eng_loop.rvalid),
      .loop_req   (loop_row.req),
      .loop_we    (loop_row.we),
      .loop_ch    (loop_row.ch),
      .loop_wdata (loop_row.wdata),
      .loop_gnt   (loop_row.gnt),
      .loop_rvalid(loop_row.rvalid),
      .host_req   (host_want && (host.bank_sel == BANK_LOOP)),
      .host_we    (host_write),
      .host_ch    (host.ch),
      .host_wdata (host_row_q[LOOP_ROW_W-1:0]),
      .host_gnt   (host_gnt[BANK_LOOP]),
      .rdata      (loop_rdata)
  );

  wb_state_bank #(
      .WIDTH(SEC_ROW_W),
      .DEPTH(DEPTH),
      .MACRO("fakeram7_64x256")
  ) u_sec (
      .clk        (clk),
      .rst_n      (rst_n),
      .eng_req    (eng_sec.req),
      .eng_we     (eng_sec.we),
      .eng_ch     (eng_sec.ch),
      .eng_wdata  (eng_sec.wdata),
      .eng_rvalid (eng_sec.rvalid),
      .loop_req   (1'b0),
      .loop_we    (1'b0),
      .loop_ch    ('0),
      .loop_wdata ('0),
      .loop_gnt   (),
      .loop_rvalid(),
      .host_req   (host_want && (host.bank_sel == BANK_SEC)),
      .host_we    (host_write),
      .host_ch    (host.ch),
      .host_wdata (host_row_q[SEC_ROW_W-1:0]),
      .host_gnt   (host_gnt[BANK_SEC]),
      .rdata      (sec_rdata)
  );

  /* verilator lint_on PINCONNECTEMPTY */

  // ---------------------------------------------------------------------------
  // Read data and grants
  // ---------------------------------------------------------------------------
  assign eng_cfg.gnt      = eng_cfg.req;
  assign eng_rate.gnt     = eng_rate.req;
  assign eng_dyn.gnt      = eng_dyn.req;
  assign eng_shadow.gnt   = eng_shadow.req;
  assign eng_loop.gnt     = eng_loop.req;
  assign eng_sec.gnt      = eng_sec.req;

  assign eng_cfg.rdata    = cfg_rdata;
  assign eng_rate.rdata   = rate_rdata;
  assign eng_dyn.rdata    = dyn_rdata;
  assign eng_shadow.rdata = shadow_rdata;
  assign eng_loop.rdata   = loop_rdata;
  assign eng_sec.rdata    = sec_rdata;

  assign loop_rate.rdata  = rate_rdata;
  assign loop_row.rdata   = loop_rdata;

  // ---------------------------------------------------------------------------
  // Host word access
  // ---------------------------------------------------------------------------
  // The host sees the dynamic row in its full layout in every build.
  always_comb begin
    dyn_host_rdata = {
      dyn_rdata[STORE_ROW_W-1:STORE_W], dyn_unpack(DYN_ROW_W'(dyn_rdata[STORE_W-1:0]), NUM_ARMS)
    };
    dyn_host_wdata = {
      host_row_q[DYN_ACC_W-1:DYN_ROW_W],
      STORE_W'(dyn_pack(dyn_row_t'(host_row_q[DYN_ROW_W-1:0]), NUM_ARMS))
    };
  end

  // A word write reads the whole row and writes it back with one word
  // replaced, because the macros have no write mask.
  always_comb begin
    row_sel = '0;
    unique case (host.bank_sel)
      BANK_CFG:    row_sel = PAD_W'(cfg_rdata);
      BANK_RATE:   row_sel = PAD_W'(rate_rdata);
      BANK_DYN:    row_sel = PAD_W'(dyn_host_rdata);
      BANK_SHADOW: row_sel = PAD_W'(shadow_rdata);
      BANK_LOOP:   row_sel = PAD_W'(loop_rdata);
      BANK_SEC:    row_sel = PAD_W'(sec_rdata);
      default:     row_sel = '0;
    endcase
  end

  always_comb begin
    row_new                           = row_sel;
    row_new[host.word*WORD_W+:WORD_W] = host.wdata;
  end

  assign host_gnt_sel = host_gnt[host.bank_sel];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      host_state_q <= HOST_IDLE;
    end else begin
      unique case (host_state_q)
        HOST_IDLE:  if (host.req) host_state_q <= HOST_READ;
        HOST_READ:  if (host_gnt_sel) host_state_q <= HOST_DATA;
        HOST_DATA:  host_state_q <= host.we ? HOST_WRITE : HOST_IDLE;
        HOST_WRITE: if (host_gnt_sel) host_state_q <= HOST_DONE;
        HOST_DONE:  host_state_q <= HOST_IDLE;
        default:    host_state_q <= HOST_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (host_state_q == HOST_DATA) host_row_q <= row_new[MAX_W-1:0];
  end

  // The write is acknowledged a cycle after its grant, so the acknowledge
  // comes from the state alone and not from the engine's bank requests.
  assign host.ack   = ((host_state_q == HOST_DATA) && !host.we) || (host_state_q == HOST_DONE);
  assign host.rdata = row_sel[host.word*WORD_W+:WORD_W];

endmodule
