// =============================================================================
// wb_sample_fmt.sv : ADC code to sample level conversion
// =============================================================================
module wb_sample_fmt
  import wb_pkg::*;
(
    input  adc_fmt_e                                   fmt,
    input  logic     [BLOCK_SAMPLES-1:0][SAMPLE_W-1:0] raw,
    output sample_t  [BLOCK_SAMPLES-1:0]               samples
);

  // Code bit 1 is the upper bit of each 2-bit ADC code. The reserved format
  // value is converted as sign-magnitude.
  always_comb begin
    for (int i = 0; i < BLOCK_SAMPLES; i++) begin
      case (fmt)
        FMT_OFFSET_BIN: begin
          samples[i].neg  = !raw[i][1];
          samples[i].mag3 = !(raw[i][1] ^ raw[i][0]);
        end
        FMT_TWOS_COMP: begin
          samples[i].neg  = raw[i][1];
          samples[i].mag3 = raw[i][1] ^ raw[i][0];
        end
        default: begin
          samples[i].neg  = raw[i][1];
          samples[i].mag3 = raw[i][0];
        end
      endcase
    end
  end

endmodule
