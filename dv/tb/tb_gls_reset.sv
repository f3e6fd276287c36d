// =============================================================================
// tb_gls_reset.sv : netlist leaves reset from X
// =============================================================================
`timescale 1ps / 1ps

module tb_gls_reset;
  // ---------------------------------------------------------------------------
  // Settings
  // ---------------------------------------------------------------------------
  parameter int RESET_CLK_CYCLES = 256;
  parameter int RESET_ADC_CYCLES = 16;
  localparam int IDLE_CLK_CYCLES = 256;
  localparam int CLK_HALF_PS = 833;
  localparam int ADC_HALF_PS = 11_111;

  // ---------------------------------------------------------------------------
  // Clocks and ports
  // ---------------------------------------------------------------------------
  logic        clk = 1'b0;
  logic        adc_clk = 1'b0;
  logic        rst_n = 1'b0;
  logic        adc_rst_n = 1'b0;
  logic        HREADYOUT;
  logic        HRESP;
  logic [31:0] HRDATA;
  logic        irq_result;
  logic        irq_meas;
  logic        irq_acq;
  logic        irq_error;
  int          errors;
  bit          adc_released;

  always #CLK_HALF_PS clk = ~clk;
  always #ADC_HALF_PS adc_clk = ~adc_clk;

  // The bus stays idle, so every output is driven only by reset and idle state.
  wb_gnss_top dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .adc_clk   (adc_clk),
      .adc_rst_n (adc_rst_n),
      .adc_l1    (2'b00),
      .adc_l5    (2'b00),
      .HSEL      (1'b0),
      .HADDR     (32'h0),
      .HTRANS    (2'b00),
      .HWRITE    (1'b0),
      .HSIZE     (3'b010),
      .HBURST    (3'b000),
      .HPROT     (4'b0000),
      .HWDATA    (32'h0),
      .HREADY    (HREADYOUT),
      .HREADYOUT (HREADYOUT),
      .HRESP     (HRESP),
      .HRDATA    (HRDATA),
      .irq_result(irq_result),
      .irq_meas  (irq_meas),
      .irq_acq   (irq_acq),
      .irq_error (irq_error)
  );

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------
  function automatic void check_known(string phase, int cycle);
    logic [5:0] control;
    control = {HREADYOUT, HRESP, irq_result, irq_meas, irq_acq, irq_error};
    if ($isunknown(control) || $isunknown(HRDATA)) begin
      errors++;
      if (errors <= 20)
        $display(
            "GLS RESET ERROR: %s cycle %0d HREADYOUT=%b HRESP=%b irq=%b%b%b%b HRDATA=%h",
            phase,
            cycle,
            HREADYOUT,
            HRESP,
            irq_result,
            irq_meas,
            irq_acq,
            irq_error,
            HRDATA
        );
    end
  endfunction

  function automatic void check_reset_values();
    if (HREADYOUT !== 1'b1 || HRESP !== 1'b0 || HRDATA !== 32'h0 || irq_result !== 1'b0 ||
        irq_meas !== 1'b0 || irq_acq !== 1'b0 || irq_error !== 1'b0) begin
      errors++;
      $display("GLS RESET ERROR: reset values HREADYOUT=%b HRESP=%b irq=%b%b%b%b HRDATA=%h",
               HREADYOUT, HRESP, irq_result, irq_meas, irq_acq, irq_error, HRDATA);
    end
  endfunction

  // ---------------------------------------------------------------------------
  // ADC domain reset
  // ---------------------------------------------------------------------------
  initial begin
    repeat (RESET_ADC_CYCLES) @(posedge adc_clk);
    @(negedge adc_clk);
    adc_rst_n    = 1'b1;
    adc_released = 1'b1;
  end

  // ---------------------------------------------------------------------------
  // Core domain reset and the verdict
  // ---------------------------------------------------------------------------
  initial begin
    repeat (RESET_CLK_CYCLES) @(posedge clk);
    @(negedge clk);
    if (!adc_released) begin
      errors++;
      $display("GLS RESET ERROR: the ADC reset is still held at the core release");
    end
    check_known("end of reset", RESET_CLK_CYCLES);
    check_reset_values();
    rst_n = 1'b1;

    for (int cycle = 1; cycle <= IDLE_CLK_CYCLES; cycle++) begin
      @(negedge clk);
      check_known("after reset", cycle);
    end

    $display("GLS RESET: reset %0d clk and %0d adc_clk cycles, %0d idle cycles checked",
             RESET_CLK_CYCLES, RESET_ADC_CYCLES, IDLE_CLK_CYCLES);
    if (errors == 0) $display("GLS RESET: PASS");
    else $display("GLS RESET: FAIL (%0d errors)", errors);
    $finish;
  end
endmodule
