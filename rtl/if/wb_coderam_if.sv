// =============================================================================
// wb_coderam_if.sv : one read port of the shared code RAM
// =============================================================================
interface wb_coderam_if #(
    parameter int ADDR_W = 13
);
  import wb_pkg::*;

  // A word is taken when req and gnt are set together. On the engine port
  // gnt offers the cycle, and on the fill port it follows the read by one
  // cycle and comes with rvalid.
  logic                   req;
  logic [     ADDR_W-1:0] addr;
  logic                   gnt;
  logic                   rvalid;
  logic [CODE_WORD_W-1:0] rdata;

  modport client(output req, output addr, input gnt, input rvalid, input rdata);
  modport ram(input req, input addr, output gnt, output rvalid, output rdata);
  modport monitor(input req, input addr, input gnt, input rvalid, input rdata);
endinterface
