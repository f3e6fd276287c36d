// =============================================================================
// wb_tb_port_chk.sv : port rules of wb_gnss_top
// =============================================================================
module wb_tb_port_chk
  import wb_tb_pkg::*;
(
    input logic        clk,
    input logic        rst_n,
    input logic        HREADYOUT,
    input logic        HRESP,
    input logic [31:0] HRDATA,
    input logic        irq_result,
    input logic        irq_meas,
    input logic        irq_acq,
    input logic        irq_error
);
  logic reset_seen = 1'b0;
  logic reset_last = 1'b0;

  always_ff @(posedge clk) begin
    reset_last <= !rst_n;
    if (!rst_n) reset_seen <= 1'b1;
  end

  // ---------------------------------------------------------------------------
  // Core reset
  // ---------------------------------------------------------------------------
  // outputs come from flops, so they show the reset one edge after rst_n
  property p_reset_outputs;
    @(posedge clk) reset_last |-> HREADYOUT && !HRESP && HRDATA == '0;
  endproperty
  a_reset_outputs :
  assert property (p_reset_outputs)
  else tb_error("AHB outputs not idle during core reset");

  // ---------------------------------------------------------------------------
  // AHB-Lite response
  // ---------------------------------------------------------------------------
  property p_error_second_cycle;
    @(posedge clk) disable iff (!rst_n) HRESP && !HREADYOUT |=> HRESP && HREADYOUT;
  endproperty
  a_error_second_cycle :
  assert property (p_error_second_cycle)
  else tb_error("ERROR response without its second cycle");

  property p_error_first_cycle;
    @(posedge clk) disable iff (!rst_n) HRESP && HREADYOUT |-> $past(
        HRESP && !HREADYOUT
    );
  endproperty
  a_error_first_cycle :
  assert property (p_error_first_cycle)
  else tb_error("ERROR response without its first cycle");

  property p_known;
    @(posedge clk) disable iff (!rst_n || !reset_seen) !$isunknown(
        {HREADYOUT, HRESP, irq_result, irq_meas, irq_acq, irq_error}
    );
  endproperty
  a_known :
  assert property (p_known)
  else tb_error("unknown value on a control output");

  // ---------------------------------------------------------------------------
  // Interrupts that a test does not unmask
  // ---------------------------------------------------------------------------
  // Measurement tests unmask irq_meas and check its level in the host script.
  logic meas_unmasked;
  initial meas_unmasked = $test$plusargs("meas_irq");

  property p_masked_units;
    @(posedge clk) disable iff (!rst_n || !reset_seen) meas_unmasked || !irq_meas;
  endproperty
  a_masked_units :
  assert property (p_masked_units)
  else tb_error("irq_meas raised while masked");
endmodule
