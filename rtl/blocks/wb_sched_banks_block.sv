// =============================================================================
// wb_sched_banks_block.sv : scheduler state bank macros, flat ports
// =============================================================================
module wb_sched_banks_block
  import wb_pkg::*;
#(
    parameter int NUM_ARMS = wb_cfg_pkg::NUM_ARMS,

    localparam int STORE_ROW_W = dyn_store_w(NUM_ARMS) + acc_row_w(NUM_ARMS)
) (
    input  logic                    clk,
    input  logic                    rst_n,
    // cfg bank
    input  logic                    bank_cfg_req,
    input  logic                    bank_cfg_we,
    input  logic [        CH_W-1:0] bank_cfg_ch,
    input  logic [   CFG_ROW_W-1:0] bank_cfg_wdata,
    output logic [   CFG_ROW_W-1:0] bank_cfg_rdata,
    // rate bank
    input  logic                    bank_rate_req,
    input  logic                    bank_rate_we,
    input  logic [        CH_W-1:0] bank_rate_ch,
    input  logic [  RATE_ROW_W-1:0] bank_rate_wdata,
    output logic [  RATE_ROW_W-1:0] bank_rate_rdata,
    // dyn bank
    input  logic                    bank_dyn_req,
    input  logic                    bank_dyn_we,
    input  logic [        CH_W-1:0] bank_dyn_ch,
    input  logic [ STORE_ROW_W-1:0] bank_dyn_wdata,
    output logic [ STORE_ROW_W-1:0] bank_dyn_rdata,
    // shadow bank
    input  logic                    bank_shadow_req,
    input  logic                    bank_shadow_we,
    input  logic [        CH_W-1:0] bank_shadow_ch,
    input  logic [SHADOW_ROW_W-1:0] bank_shadow_wdata,
    output logic [SHADOW_ROW_W-1:0] bank_shadow_rdata,
    // loop bank
    input  logic                    bank_loop_req,
    input  logic                    bank_loop_we,
    input  logic [        CH_W-1:0] bank_loop_ch,
    input  logic [  LOOP_ROW_W-1:0] bank_loop_wdata,
    output logic [  LOOP_ROW_W-1:0] bank_loop_rdata,
    // sec bank
    input  logic                    bank_sec_req,
    input  logic                    bank_sec_we,
    input  logic [        CH_W-1:0] bank_sec_ch,
    input  logic [   SEC_ROW_W-1:0] bank_sec_wdata,
    output logic [   SEC_ROW_W-1:0] bank_sec_rdata,
    // loop rate bank
    input  logic                    loop_rate_req,
    input  logic                    loop_rate_we,
    input  logic [        CH_W-1:0] loop_rate_ch,
    input  logic [  RATE_ROW_W-1:0] loop_rate_wdata,
    output logic [  RATE_ROW_W-1:0] loop_rate_rdata,
    // loop row bank
    input  logic                    loop_row_req,
    input  logic                    loop_row_we,
    input  logic [        CH_W-1:0] loop_row_ch,
    input  logic [  LOOP_ROW_W-1:0] loop_row_wdata,
    output logic [  LOOP_ROW_W-1:0] loop_row_rdata
);

  // ===========================================================================
  // Boundaries
  // ===========================================================================
  wb_bank_if #(.WIDTH(CFG_ROW_W)) bank_cfg ();

  wb_bank_if #(.WIDTH(RATE_ROW_W)) bank_rate ();

  wb_bank_if #(.WIDTH(STORE_ROW_W)) bank_dyn ();

  wb_bank_if #(.WIDTH(SHADOW_ROW_W)) bank_shadow ();

  wb_bank_if #(.WIDTH(LOOP_ROW_W)) bank_loop ();

  wb_bank_if #(.WIDTH(SEC_ROW_W)) bank_sec ();

  wb_bank_if #(.WIDTH(RATE_ROW_W)) loop_rate ();

  wb_bank_if #(.WIDTH(LOOP_ROW_W)) loop_row ();

  // ===========================================================================
  // Scheduler side
  // ===========================================================================
  assign bank_cfg.req = bank_cfg_req;
  assign bank_cfg.we = bank_cfg_we;
  assign bank_cfg.ch = bank_cfg_ch;
  assign bank_cfg.wdata = bank_cfg_wdata;
  assign bank_cfg_rdata = bank_cfg.rdata;

  assign bank_rate.req = bank_rate_req;
  assign bank_rate.we = bank_rate_we;
  assign bank_rate.ch = bank_rate_ch;
  assign bank_rate.wdata = bank_rate_wdata;
  assign bank_rate_rdata = bank_rate.rdata;

  assign bank_dyn.req = bank_dyn_req;
  assign bank_dyn.we = bank_dyn_we;
  assign bank_dyn.ch = bank_dyn_ch;
  assign bank_dyn.wdata = bank_dyn_wdata;
  assign bank_dyn_rdata = bank_dyn.rdata;

  assign bank_shadow.req = bank_shadow_req;
  assign bank_shadow.we = bank_shadow_we;
  assign bank_shadow.ch = bank_shadow_ch;
  assign bank_shadow.wdata = bank_shadow_wdata;
  assign bank_shadow_rdata = bank_shadow.rdata;

  assign bank_loop.req = bank_loop_req;
  assign bank_loop.we = bank_loop_we;
  assign bank_loop.ch = bank_loop_ch;
  assign bank_loop.wdata = bank_loop_wdata;
  assign bank_loop_rdata = bank_loop.rdata;

  assign bank_sec.req = bank_sec_req;
  assign bank_sec.we = bank_sec_we;
  assign bank_sec.ch = bank_sec_ch;
  assign bank_sec.wdata = bank_sec_wdata;
  assign bank_sec_rdata = bank_sec.rdata;

  // ===========================================================================
  // Loop assist
  // ===========================================================================
  assign loop_rate.req = loop_rate_req;
  assign loop_rate.we = loop_rate_we;
  assign loop_rate.ch = loop_rate_ch;
  assign loop_rate.wdata = loop_rate_wdata;
  assign loop_rate_rdata = bank_rate.rdata;

  assign loop_row.req = loop_row_req;
  assign loop_row.we = loop_row_we;
  assign loop_row.ch = loop_row_ch;
  assign loop_row.wdata = loop_row_wdata;
  assign loop_row_rdata = bank_loop.rdata;

  // ===========================================================================
  // Banks
  // ===========================================================================
  wb_state_banks #(
      .NUM_ARMS(NUM_ARMS)
  ) u_banks (
      .clk      (clk),
      .rst_n    (rst_n),
      .cfg      (bank_cfg.bank),
      .rate     (bank_rate.bank),
      .dyn      (bank_dyn.bank),
      .shadow   (bank_shadow.bank),
      .loop     (bank_loop.bank),
      .sec      (bank_sec.bank),
      .loop_rate(loop_rate.monitor),
      .loop_row (loop_row.monitor)
  );

endmodule
