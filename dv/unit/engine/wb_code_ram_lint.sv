// =============================================================================
// wb_code_ram_lint.sv : code RAM with flat ports for lint
// =============================================================================
module wb_code_ram_lint
  import wb_pkg::*;
#(
    parameter int CODE_SLOTS = wb_cfg_pkg::CODE_SLOTS,

    localparam int CODE_ADDR_W = wb_engine_pkg::CODE_ADDR_W
) (
    input  logic                   clk,
    input  logic                   rst_n,
    // engine
    input  logic                   engine_req,
    input  logic [CODE_ADDR_W-1:0] engine_addr,
    output logic                   engine_gnt,
    output logic                   engine_rvalid,
    output logic [CODE_WORD_W-1:0] engine_rdata,
    // acquisition
    input  logic                   acq_req,
    input  logic [CODE_ADDR_W-1:0] acq_addr,
    output logic                   acq_gnt,
    output logic                   acq_rvalid,
    output logic [CODE_WORD_W-1:0] acq_rdata,
    // host window
    input  logic                   host_req,
    input  logic                   host_we,
    input  logic [    HADDR_W-1:0] host_addr,
    input  logic [           31:0] host_wdata,
    output logic                   host_done,
    output logic                   host_err,
    output logic [           31:0] host_rdata
);

  // ===========================================================================
  // Boundaries
  // ===========================================================================
  wb_coderam_if #(.ADDR_W(CODE_ADDR_W)) engine ();

  wb_coderam_if #(.ADDR_W(CODE_ADDR_W)) acq ();

  wb_reg_if host ();

  assign engine.req    = engine_req;
  assign engine.addr   = engine_addr;
  assign engine_gnt    = engine.gnt;
  assign engine_rvalid = engine.rvalid;
  assign engine_rdata  = engine.rdata;

  assign acq.req       = acq_req;
  assign acq.addr      = acq_addr;
  assign acq_gnt       = acq.gnt;
  assign acq_rvalid    = acq.rvalid;
  assign acq_rdata     = acq.rdata;

  assign host.req      = host_req;
  assign host.we       = host_we;
  assign host.addr     = host_addr;
  assign host.wdata    = host_wdata;
  assign host_done     = host.done;
  assign host_err      = host.err;
  assign host_rdata    = host.rdata;

  // ===========================================================================
  // Code RAM
  // ===========================================================================
  wb_code_ram #(
      .CODE_SLOTS(CODE_SLOTS)
  ) u_code_ram (
      .clk   (clk),
      .rst_n (rst_n),
      .engine(engine.ram),
      .acq   (acq.ram),
      .host  (host.slave)
  );

endmodule
