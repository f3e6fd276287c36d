// =============================================================================
// wb_bank_word_if.sv : host word access to the state banks
// =============================================================================
interface wb_bank_word_if;
  import wb_pkg::*;

  localparam int WORD_SEL_W = 5;

  logic                   req;
  logic                   we;
  bank_e                  bank_sel;
  logic  [      CH_W-1:0] ch;
  logic  [WORD_SEL_W-1:0] word;
  logic  [          31:0] wdata;
  logic                   ack;
  logic  [          31:0] rdata;

  modport master(
      output req,
      output we,
      output bank_sel,
      output ch,
      output word,
      output wdata,
      input ack,
      input rdata
  );
  modport bank(
      input req,
      input we,
      input bank_sel,
      input ch,
      input word,
      input wdata,
      output ack,
      output rdata
  );
  modport monitor(
      input req,
      input we,
      input bank_sel,
      input ch,
      input word,
      input wdata,
      input ack,
      input rdata
  );
endinterface
