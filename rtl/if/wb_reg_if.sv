// =============================================================================
// wb_reg_if.sv : internal register bus with wait states
// =============================================================================
interface wb_reg_if;
  import wb_pkg::*;

  logic               req;
  logic               we;
  logic [HADDR_W-1:0] addr;
  logic [       31:0] wdata;
  logic               done;
  logic               err;
  logic [       31:0] rdata;

  modport master(
      output req,
      output we,
      output addr,
      output wdata,
      input done,
      input err,
      input rdata
  );
  modport slave(
      input req,
      input we,
      input addr,
      input wdata,
      output done,
      output err,
      output rdata
  );
  modport monitor(input req, input we, input addr, input wdata, input done, input err, input rdata);
endinterface
