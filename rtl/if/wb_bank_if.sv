// =============================================================================
// wb_bank_if.sv : full-row port of one state bank
// =============================================================================
interface wb_bank_if #(
    parameter int WIDTH = 64
);
  import wb_pkg::*;

  logic             req;
  logic             we;
  logic [ CH_W-1:0] ch;
  logic [WIDTH-1:0] wdata;
  logic             gnt;
  logic             rvalid;
  logic [WIDTH-1:0] rdata;

  modport master(
      output req,
      output we,
      output ch,
      output wdata,
      input gnt,
      input rvalid,
      input rdata
  );
  modport bank(input req, input we, input ch, input wdata, output gnt, output rvalid, output rdata);
  modport monitor(input req, input we, input ch, input wdata, input gnt, input rvalid, input rdata);
endinterface
