// =============================================================================
// wb_state_access.sv : state bank requests, loop grants and host words
// =============================================================================
module wb_state_access
  import wb_pkg::*;
#(
    parameter int NUM_ARMS = 6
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

    // host words
    wb_bank_word_if.bank host,

    // loop assist, its grants, read valid and read data
    wb_bank_if.bank loop_rate,
    wb_bank_if.bank loop_row,

    // bank macros
    wb_bank_if.master bank_cfg,
    wb_bank_if.master bank_rate,
    wb_bank_if.master bank_dyn,
    wb_bank_if.master bank_shadow,
    wb_bank_if.master bank_loop,
    wb_bank_if.master bank_sec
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

  host_state_e                   host_state_q;
  logic        [      MAX_W-1:0] host_row_q;
  logic                          host_want;
  logic                          host_write;
  logic        [  NUM_BANKS-1:0] host_req;
  logic        [  NUM_BANKS-1:0] host_gnt;
  logic                          host_gnt_sel;
  logic        [      PAD_W-1:0] row_sel;
  // padding of the last word is dropped on the write
  /* verilator lint_off UNUSEDSIGNAL */
  logic        [      PAD_W-1:0] row_new;
  /* verilator lint_on UNUSEDSIGNAL */
  logic        [  DYN_ACC_W-1:0] dyn_host_rdata;
  logic        [STORE_ROW_W-1:0] dyn_host_wdata;

  assign host_want = (host_state_q == HOST_READ) || (host_state_q == HOST_WRITE);
  assign host_write = (host_state_q == HOST_WRITE);

  // ---------------------------------------------------------------------------
  // Engine, then host
  // ---------------------------------------------------------------------------
  assign host_req[BANK_CFG] = host_want && (host.bank_sel == BANK_CFG);
  assign bank_cfg.req = eng_cfg.req || host_req[BANK_CFG];
  assign bank_cfg.we = eng_cfg.req ? eng_cfg.we : host_write;
  assign bank_cfg.ch = eng_cfg.req ? eng_cfg.ch : host.ch;
  assign bank_cfg.wdata = eng_cfg.req ? eng_cfg.wdata : host_row_q[CFG_ROW_W-1:0];
  assign host_gnt[BANK_CFG] = host_req[BANK_CFG] && !eng_cfg.req;

  assign host_req[BANK_RATE] = host_want && (host.bank_sel == BANK_RATE);
  assign bank_rate.req = eng_rate.req || host_req[BANK_RATE];
  assign bank_rate.we = eng_rate.req ? eng_rate.we : host_write;
  assign bank_rate.ch = eng_rate.req ? eng_rate.ch : host.ch;
  assign bank_rate.wdata = eng_rate.req ? eng_rate.wdata : host_row_q[RATE_ROW_W-1:0];
  assign host_gnt[BANK_RATE] = host_req[BANK_RATE] && !eng_rate.req;

  assign host_req[BANK_DYN] = host_want && (host.bank_sel == BANK_DYN);
  assign bank_dyn.req = eng_dyn.req || host_req[BANK_DYN];
  assign bank_dyn.we = eng_dyn.req ? eng_dyn.we : host_write;
  assign bank_dyn.ch = eng_dyn.req ? eng_dyn.ch : host.ch;
  assign bank_dyn.wdata = eng_dyn.req ? eng_dyn.wdata : dyn_host_wdata;
  assign host_gnt[BANK_DYN] = host_req[BANK_DYN] && !eng_dyn.req;

  assign host_req[BANK_SHADOW] = host_want && (host.bank_sel == BANK_SHADOW);
  assign bank_shadow.req = eng_shadow.req || host_req[BANK_SHADOW];
  assign bank_shadow.we = eng_shadow.req ? eng_shadow.we : host_write;
  assign bank_shadow.ch = eng_shadow.req ? eng_shadow.ch : host.ch;
  assign bank_shadow.wdata = eng_shadow.req ? eng_shadow.wdata : host_row_q[SHADOW_ROW_W-1:0];
  assign host_gnt[BANK_SHADOW] = host_req[BANK_SHADOW] && !eng_shadow.req;

  assign host_req[BANK_LOOP] = host_want && (host.bank_sel == BANK_LOOP);
  assign bank_loop.req = eng_loop.req || host_req[BANK_LOOP];
  assign bank_loop.we = eng_loop.req ? eng_loop.we : host_write;
  assign bank_loop.ch = eng_loop.req ? eng_loop.ch : host.ch;
  assign bank_loop.wdata = eng_loop.req ? eng_loop.wdata : host_row_q[LOOP_ROW_W-1:0];
  assign host_gnt[BANK_LOOP] = host_req[BANK_LOOP] && !eng_loop.req;

  assign host_req[BANK_SEC] = host_want && (host.bank_sel == BANK_SEC);
  assign bank_sec.req = eng_sec.req || host_req[BANK_SEC];
  assign bank_sec.we = eng_sec.req ? eng_sec.we : host_write;
  assign bank_sec.ch = eng_sec.req ? eng_sec.ch : host.ch;
  assign bank_sec.wdata = eng_sec.req ? eng_sec.wdata : host_row_q[SEC_ROW_W-1:0];
  assign host_gnt[BANK_SEC] = host_req[BANK_SEC] && !eng_sec.req;

  // ---------------------------------------------------------------------------
  // Engine ports
  // ---------------------------------------------------------------------------
  logic [NUM_BANKS-1:0] eng_rvalid_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      eng_rvalid_q <= '0;
    end else begin
      eng_rvalid_q[BANK_CFG] <= eng_cfg.req && !eng_cfg.we;
      eng_rvalid_q[BANK_RATE] <= eng_rate.req && !eng_rate.we;
      eng_rvalid_q[BANK_DYN] <= eng_dyn.req && !eng_dyn.we;
      eng_rvalid_q[BANK_SHADOW] <= eng_shadow.req && !eng_shadow.we;
      eng_rvalid_q[BANK_LOOP] <= eng_loop.req && !eng_loop.we;
      eng_rvalid_q[BANK_SEC] <= eng_sec.req && !eng_sec.we;
    end
  end

  assign eng_cfg.gnt = eng_cfg.req;
  assign eng_rate.gnt = eng_rate.req;
  assign eng_dyn.gnt = eng_dyn.req;
  assign eng_shadow.gnt = eng_shadow.req;
  assign eng_loop.gnt = eng_loop.req;
  assign eng_sec.gnt = eng_sec.req;
  assign eng_cfg.rdata = bank_cfg.rdata;
  assign eng_rate.rdata = bank_rate.rdata;
  assign eng_dyn.rdata = bank_dyn.rdata;
  assign eng_shadow.rdata = bank_shadow.rdata;
  assign eng_loop.rdata = bank_loop.rdata;
  assign eng_sec.rdata = bank_sec.rdata;

  assign eng_cfg.rvalid = eng_rvalid_q[BANK_CFG];
  assign eng_rate.rvalid = eng_rvalid_q[BANK_RATE];
  assign eng_dyn.rvalid = eng_rvalid_q[BANK_DYN];
  assign eng_shadow.rvalid = eng_rvalid_q[BANK_SHADOW];
  assign eng_loop.rvalid = eng_rvalid_q[BANK_LOOP];
  assign eng_sec.rvalid = eng_rvalid_q[BANK_SEC];

  // ---------------------------------------------------------------------------
  // Loop assist grants
  // ---------------------------------------------------------------------------
  // The loop assist is served last, and the banks select its port from the
  // same requests. In the layout blocks its read data leaves the banks' block
  // straight.
  assign loop_rate.gnt   = loop_rate.req && !bank_rate.req;
  assign loop_row.gnt    = loop_row.req && !bank_loop.req;
  assign loop_rate.rdata = bank_rate.rdata;
  assign loop_row.rdata  = bank_loop.rdata;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      loop_rate.rvalid <= 1'b0;
      loop_row.rvalid  <= 1'b0;
    end else begin
      loop_rate.rvalid <= loop_rate.gnt && !loop_rate.we;
      loop_row.rvalid  <= loop_row.gnt && !loop_row.we;
    end
  end

  // ---------------------------------------------------------------------------
  // Host word access
  // ---------------------------------------------------------------------------
  // The host sees the dynamic row in its full layout in every build.
  always_comb begin
    dyn_host_rdata = {
      bank_dyn.rdata[STORE_ROW_W-1:STORE_W],
      dyn_unpack(DYN_ROW_W'(bank_dyn.rdata[STORE_W-1:0]), NUM_ARMS)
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
      BANK_CFG:    row_sel = PAD_W'(bank_cfg.rdata);
      BANK_RATE:   row_sel = PAD_W'(bank_rate.rdata);
      BANK_DYN:    row_sel = PAD_W'(dyn_host_rdata);
      BANK_SHADOW: row_sel = PAD_W'(bank_shadow.rdata);
      BANK_LOOP:   row_sel = PAD_W'(bank_loop.rdata);
      BANK_SEC:    row_sel = PAD_W'(bank_sec.rdata);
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
