// =============================================================================
// wb_code_ram_block.sv : code RAM with flat ports for layout
// =============================================================================
module wb_code_ram_block
  import wb_pkg::*;
#(
    parameter int CODE_SLOTS = wb_cfg_pkg::CODE_SLOTS,

    localparam int CODE_ADDR_W = wb_engine_pkg::CODE_ADDR_W
) (
    input  logic                   clk,
    input  logic                   rst_n,
    // engine port
    input  logic                   code_req,
    input  logic [CODE_ADDR_W-1:0] code_addr,
    output logic                   code_gnt,
    output logic                   code_rvalid,
    output logic [CODE_WORD_W-1:0] code_rdata,
    // code fill port
    input  logic                   acq_req,
    input  logic [CODE_ADDR_W-1:0] acq_addr,
    output logic                   acq_gnt,
    output logic                   acq_rvalid,
    output logic [CODE_WORD_W-1:0] acq_rdata,
    // registers
    input  logic                   regs_req,
    input  logic                   regs_we,
    input  logic [    HADDR_W-1:0] regs_addr,
    input  logic [           31:0] regs_wdata,
    output logic                   regs_done,
    output logic                   regs_err,
    output logic [           31:0] regs_rdata
);

  // ===========================================================================
  // Boundaries
  // ===========================================================================
  wb_coderam_if #(.ADDR_W(CODE_ADDR_W)) code ();

  wb_coderam_if #(.ADDR_W(CODE_ADDR_W)) acq ();

  wb_reg_if regs ();

  // ===========================================================================
  // Engine port
  // ===========================================================================
  assign code.req    = code_req;
  assign code.addr   = code_addr;
  assign code_gnt    = code.gnt;
  assign code_rvalid = code.rvalid;
  assign code_rdata  = code.rdata;

  // ===========================================================================
  // Code fill port
  // ===========================================================================
  assign acq.req     = acq_req;
  assign acq.addr    = acq_addr;
  assign acq_gnt     = acq.gnt;
  assign acq_rvalid  = acq.rvalid;
  assign acq_rdata   = acq.rdata;

  // ===========================================================================
  // Registers
  // ===========================================================================
  assign regs.req    = regs_req;
  assign regs.we     = regs_we;
  assign regs.addr   = regs_addr;
  assign regs.wdata  = regs_wdata;
  assign regs_done   = regs.done;
  assign regs_err    = regs.err;
  assign regs_rdata  = regs.rdata;

  // ===========================================================================
  // Code RAM
  // ===========================================================================
  wb_code_ram #(
      .CODE_SLOTS(CODE_SLOTS)
  ) u_code_ram (
      .clk   (clk),
      .rst_n (rst_n),
      .engine(code.ram),
      .acq   (acq.ram),
      .host  (regs.slave)
  );

endmodule
