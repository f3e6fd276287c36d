// =============================================================================
// wb_sched.sv : channel scheduler and state banks
// =============================================================================
module wb_sched
  import wb_pkg::*;
#(
    parameter  int NUM_CHANNELS = 64,
    parameter  int NUM_ARMS     = 6,
    parameter  int NUM_BANDS    = 2,
    parameter  int CODE_SLOTS   = 36,
    parameter  int VISIT_LEN    = wb_pkg::VISIT_MAX,
    parameter  int HALT_LAG     = wb_pkg::OVERRUN_LAG,
    parameter  int POS_BITS     = wb_pkg::POS_W,
    parameter  int AHEAD_MAX    = wb_pkg::FUTURE_LIMIT,
    parameter  int WB_DEPTH     = 4,
    localparam int STORE_ROW_W  = dyn_store_w(NUM_ARMS) + acc_row_w(NUM_ARMS)
) (
    input logic                clk,
    input logic                rst_n,
          wb_visit_if.sched    visit,
          wb_csr_if.sched      csr,
          wb_reg_if.slave      regs,
          wb_bank_if.bank      loop_rate,
          wb_bank_if.bank      loop_row,
          wb_loop_req_if.sched loop_req,
          wb_meas_if.sched     meas
);

  // ---------------------------------------------------------------------------
  // Bank ports
  // ---------------------------------------------------------------------------
  wb_bank_if #(.WIDTH(CFG_ROW_W)) bank_cfg ();
  wb_bank_if #(.WIDTH(RATE_ROW_W)) bank_rate ();
  wb_bank_if #(.WIDTH(STORE_ROW_W)) bank_dyn ();
  wb_bank_if #(.WIDTH(SHADOW_ROW_W)) bank_shadow ();
  wb_bank_if #(.WIDTH(LOOP_ROW_W)) bank_loop ();
  wb_bank_if #(.WIDTH(SEC_ROW_W)) bank_sec ();

  // ---------------------------------------------------------------------------
  // Loop assist ports
  // ---------------------------------------------------------------------------
  // The scheduler side answers the loop assist, and the banks take its
  // requests from a copy of its ports.
  wb_bank_if #(.WIDTH(RATE_ROW_W)) loop_rate_view ();
  wb_bank_if #(.WIDTH(LOOP_ROW_W)) loop_row_view ();

  assign loop_rate_view.req    = loop_rate.req;
  assign loop_rate_view.we     = loop_rate.we;
  assign loop_rate_view.ch     = loop_rate.ch;
  assign loop_rate_view.wdata  = loop_rate.wdata;
  assign loop_rate_view.gnt    = loop_rate.gnt;
  assign loop_rate_view.rvalid = loop_rate.rvalid;
  assign loop_rate_view.rdata  = loop_rate.rdata;

  assign loop_row_view.req     = loop_row.req;
  assign loop_row_view.we      = loop_row.we;
  assign loop_row_view.ch      = loop_row.ch;
  assign loop_row_view.wdata   = loop_row.wdata;
  assign loop_row_view.gnt     = loop_row.gnt;
  assign loop_row_view.rvalid  = loop_row.rvalid;
  assign loop_row_view.rdata   = loop_row.rdata;

  // ---------------------------------------------------------------------------
  // Scheduler
  // ---------------------------------------------------------------------------
  wb_sched_core #(
      .NUM_CHANNELS(NUM_CHANNELS),
      .NUM_ARMS    (NUM_ARMS),
      .NUM_BANDS   (NUM_BANDS),
      .CODE_SLOTS  (CODE_SLOTS),
      .VISIT_LEN   (VISIT_LEN),
      .HALT_LAG    (HALT_LAG),
      .POS_BITS    (POS_BITS),
      .AHEAD_MAX   (AHEAD_MAX),
      .WB_DEPTH    (WB_DEPTH)
  ) u_core (
      .clk        (clk),
      .rst_n      (rst_n),
      .visit      (visit),
      .csr        (csr),
      .regs       (regs),
      .loop_rate  (loop_rate),
      .loop_row   (loop_row),
      .loop_req   (loop_req),
      .meas       (meas),
      .bank_cfg   (bank_cfg.master),
      .bank_rate  (bank_rate.master),
      .bank_dyn   (bank_dyn.master),
      .bank_shadow(bank_shadow.master),
      .bank_loop  (bank_loop.master),
      .bank_sec   (bank_sec.master)
  );

  // ---------------------------------------------------------------------------
  // State banks
  // ---------------------------------------------------------------------------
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
      .loop_rate(loop_rate_view.monitor),
      .loop_row (loop_row_view.monitor)
  );

endmodule
