// =============================================================================
// wb_tb_adc_if.sv : ADC pins and ADC-domain reset
// =============================================================================
interface wb_tb_adc_if;
  logic       adc_clk;
  logic       adc_rst_n;
  logic [1:0] adc_l1;
  logic [1:0] adc_l5;
endinterface
