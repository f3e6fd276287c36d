// =============================================================================
// wb_state_banks.sv : channel state bank macros
// =============================================================================
module wb_state_banks
  import wb_pkg::*;
#(
    parameter int NUM_ARMS = 6,
    parameter int DEPTH    = 64
) (
    input logic clk,
    input logic rst_n,

    // scheduler side, after its engine and host select
    wb_bank_if.bank cfg,
    wb_bank_if.bank rate,
    wb_bank_if.bank dyn,
    wb_bank_if.bank shadow,
    wb_bank_if.bank loop,
    wb_bank_if.bank sec,

    // loop assist requests, granted and answered by the scheduler side
    wb_bank_if.monitor loop_rate,
    wb_bank_if.monitor loop_row
);

  localparam int STORE_ROW_W = dyn_store_w(NUM_ARMS) + acc_row_w(NUM_ARMS);

  // ---------------------------------------------------------------------------
  // Banks
  // ---------------------------------------------------------------------------
  // Only the rate and loop banks have a loop assist port.
  wb_state_bank #(
      .WIDTH(CFG_ROW_W),
      .DEPTH(DEPTH),
      .MACRO("fakeram7_64x256"),
      .LOOP (1'b0)
  ) u_cfg (
      .clk         (clk),
      .rst_n       (rst_n),
      .sched_req   (cfg.req),
      .sched_we    (cfg.we),
      .sched_ch    (cfg.ch),
      .sched_wdata (cfg.wdata),
      .sched_rvalid(cfg.rvalid),
      .loop_req    (1'b0),
      .loop_we     (1'b0),
      .loop_ch     ('0),
      .loop_wdata  ('0),
      .rdata       (cfg.rdata)
  );

  wb_state_bank #(
      .WIDTH(RATE_ROW_W),
      .DEPTH(DEPTH),
      .MACRO("fakeram7_64x25")
  ) u_rate (
      .clk         (clk),
      .rst_n       (rst_n),
      .sched_req   (rate.req),
      .sched_we    (rate.we),
      .sched_ch    (rate.ch),
      .sched_wdata (rate.wdata),
      .sched_rvalid(rate.rvalid),
      .loop_req    (loop_rate.req),
      .loop_we     (loop_rate.we),
      .loop_ch     (loop_rate.ch),
      .loop_wdata  (loop_rate.wdata),
      .rdata       (rate.rdata)
  );

  wb_state_bank #(
      .WIDTH(STORE_ROW_W),
      .DEPTH(DEPTH),
      .MACRO("fakeram7_64x256"),
      .LOOP (1'b0)
  ) u_dyn (
      .clk         (clk),
      .rst_n       (rst_n),
      .sched_req   (dyn.req),
      .sched_we    (dyn.we),
      .sched_ch    (dyn.ch),
      .sched_wdata (dyn.wdata),
      .sched_rvalid(dyn.rvalid),
      .loop_req    (1'b0),
      .loop_we     (1'b0),
      .loop_ch     ('0),
      .loop_wdata  ('0),
      .rdata       (dyn.rdata)
  );

  wb_state_bank #(
      .WIDTH(SHADOW_ROW_W),
      .DEPTH(DEPTH),
      .MACRO("fakeram7_64x256"),
      .LOOP (1'b0)
  ) u_shadow (
      .clk         (clk),
      .rst_n       (rst_n),
      .sched_req   (shadow.req),
      .sched_we    (shadow.we),
      .sched_ch    (shadow.ch),
      .sched_wdata (shadow.wdata),
      .sched_rvalid(shadow.rvalid),
      .loop_req    (1'b0),
      .loop_we     (1'b0),
      .loop_ch     ('0),
      .loop_wdata  ('0),
      .rdata       (shadow.rdata)
  );

  wb_state_bank #(
      .WIDTH(LOOP_ROW_W),
      .DEPTH(DEPTH),
      .MACRO("fakeram7_64x256")
  ) u_loop (
      .clk         (clk),
      .rst_n       (rst_n),
      .sched_req   (loop.req),
      .sched_we    (loop.we),
      .sched_ch    (loop.ch),
      .sched_wdata (loop.wdata),
      .sched_rvalid(loop.rvalid),
      .loop_req    (loop_row.req),
      .loop_we     (loop_row.we),
      .loop_ch     (loop_row.ch),
      .loop_wdata  (loop_row.wdata),
      .rdata       (loop.rdata)
  );

  wb_state_bank #(
      .WIDTH(SEC_ROW_W),
      .DEPTH(DEPTH),
      .MACRO("fakeram7_64x256"),
      .LOOP (1'b0)
  ) u_sec (
      .clk         (clk),
      .rst_n       (rst_n),
      .sched_req   (sec.req),
      .sched_we    (sec.we),
      .sched_ch    (sec.ch),
      .sched_wdata (sec.wdata),
      .sched_rvalid(sec.rvalid),
      .loop_req    (1'b0),
      .loop_we     (1'b0),
      .loop_ch     ('0),
      .loop_wdata  ('0),
      .rdata       (sec.rdata)
  );


  // ---------------------------------------------------------------------------
  // Grants
  // ---------------------------------------------------------------------------
  // The scheduler side is never refused. The loop assist's grants come from
  // the scheduler side, which holds the requests that decide them.
  assign cfg.gnt    = 1'b1;
  assign rate.gnt   = 1'b1;
  assign dyn.gnt    = 1'b1;
  assign shadow.gnt = 1'b1;
  assign loop.gnt   = 1'b1;
  assign sec.gnt    = 1'b1;

endmodule
