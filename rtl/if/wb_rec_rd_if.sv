// =============================================================================
// wb_rec_rd_if.sv : tracking record read port of the loop assist
// =============================================================================
interface wb_rec_rd_if #(
    parameter int RECORD_W = 291
);
  import wb_pkg::*;

  // req is held until gnt, and rdata is valid with rvalid, one cycle later;
  // rdata is {values, header} of the half visible at the grant
  logic                req;
  logic [    CH_W-1:0] ch;
  logic                gnt;
  logic                rvalid;
  logic [RECORD_W-1:0] rdata;

  modport client(output req, output ch, input gnt, input rvalid, input rdata);
  modport server(input req, input ch, output gnt, output rvalid, output rdata);
  modport monitor(input req, input ch, input gnt, input rvalid, input rdata);
endinterface
