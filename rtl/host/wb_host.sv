// =============================================================================
// wb_host.sv : host interface unit
// =============================================================================
module wb_host
  import wb_pkg::*;
#(
    parameter int NUM_CHANNELS = 64,
    parameter int NUM_ARMS     = 6,
    parameter int NUM_BANDS    = 2,
    parameter int CODE_SLOTS   = 36
) (
    input logic clk,
    input logic rst_n,

    // AHB-Lite
    input  logic        HSEL,
    input  logic [31:0] HADDR,
    input  logic [ 1:0] HTRANS,
    input  logic        HWRITE,
    input  logic [ 2:0] HSIZE,
    input  logic [ 2:0] HBURST,
    input  logic [ 3:0] HPROT,
    input  logic [31:0] HWDATA,
    input  logic        HREADY,
    output logic        HREADYOUT,
    output logic        HRESP,
    output logic [31:0] HRDATA,

    // units
    wb_csr_if.host   csr,
    wb_reg_if.master chan,
    wb_reg_if.master results,
    wb_reg_if.master code,
    wb_reg_if.master meas,
    wb_reg_if.master acq,

    // interrupts
    output logic irq_result,
    output logic irq_meas,
    output logic irq_acq,
    output logic irq_error
);

  logic [HADDR_W-1:0] look_addr;
  logic [       31:0] look_rdata;
  logic               fast_start;
  logic [       31:0] fast_wdata;

  wb_reg_if checked ();

  // ---------------------------------------------------------------------------
  // Bus front end
  // ---------------------------------------------------------------------------
  wb_ahb_slave #(
      .NUM_CHANNELS(NUM_CHANNELS),
      .NUM_ARMS    (NUM_ARMS),
      .CODE_SLOTS  (CODE_SLOTS)
  ) u_ahb (
      .clk       (clk),
      .rst_n     (rst_n),
      .HSEL      (HSEL),
      .HADDR     (HADDR),
      .HTRANS    (HTRANS),
      .HWRITE    (HWRITE),
      .HSIZE     (HSIZE),
      .HBURST    (HBURST),
      .HPROT     (HPROT),
      .HWDATA    (HWDATA),
      .HREADY    (HREADY),
      .HREADYOUT (HREADYOUT),
      .HRESP     (HRESP),
      .HRDATA    (HRDATA),
      .look_addr (look_addr),
      .look_rdata(look_rdata),
      .fast_start(fast_start),
      .fast_wdata(fast_wdata),
      .checked   (checked.master),
      .chan      (chan),
      .results   (results),
      .code      (code),
      .meas      (meas),
      .acq       (acq)
  );

  // ---------------------------------------------------------------------------
  // Global registers
  // ---------------------------------------------------------------------------
  wb_host_regs #(
      .NUM_CHANNELS(NUM_CHANNELS),
      .NUM_ARMS    (NUM_ARMS),
      .NUM_BANDS   (NUM_BANDS),
      .CODE_SLOTS  (CODE_SLOTS)
  ) u_regs (
      .clk       (clk),
      .rst_n     (rst_n),
      .look_addr (look_addr),
      .look_rdata(look_rdata),
      .fast_start(fast_start),
      .fast_wdata(fast_wdata),
      .checked   (checked.slave),
      .csr       (csr),
      .irq_result(irq_result),
      .irq_meas  (irq_meas),
      .irq_acq   (irq_acq),
      .irq_error (irq_error)
  );

endmodule
