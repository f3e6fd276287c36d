// =============================================================================
// wb_tb_ahb_if.sv : AHB-Lite bus, core reset and core clock hold
// =============================================================================
interface wb_tb_ahb_if (
    input logic clk
);
  logic        rst_n;
  logic        HSEL;
  logic [31:0] HADDR;
  logic [ 1:0] HTRANS;
  logic        HWRITE;
  logic [ 2:0] HSIZE;
  logic [ 2:0] HBURST;
  logic [ 3:0] HPROT;
  logic [31:0] HWDATA;
  logic        HREADY;
  logic        HREADYOUT;
  logic        HRESP;
  logic [31:0] HRDATA;
  logic        irq_result;
  logic        irq_meas;
  logic        irq_acq;
  logic        irq_error;
  logic        clk_hold = 1'b0;
endinterface
