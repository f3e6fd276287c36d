// =============================================================================
// wb_tb_txn.svh : one AHB-Lite transfer or bus reset
// =============================================================================
class wb_tb_txn;
  typedef enum {
    ACCESS,
    CORE_RESET
  } kind_e;

  kind_e         kind          = ACCESS;
  bit     [31:0] addr;
  bit            write;
  bit     [31:0] wdata;
  bit     [ 2:0] size          = 3'd2;
  bit     [31:0] rdata;
  bit            error;
  int            waits;
  bit            done;
  longint        done_cycle;

  // no idle cycle before the address phase, and the cycle it was first driven
  bit            back_to_back;
  longint        addr_cycle;

  // bus reset only
  int            reset_cycles;

  // ended by a core reset during its wait states, with no response
  bit            reset_cut;

  function new(kind_e kind = ACCESS, bit [31:0] addr = '0, bit write = 1'b0, bit [31:0] wdata = '0,
               bit [2:0] size = 3'd2);
    this.kind  = kind;
    this.addr  = addr;
    this.write = write;
    this.wdata = wdata;
    this.size  = size;
  endfunction
endclass
