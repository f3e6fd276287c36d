// =============================================================================
// wb_engine_pkg.sv : engine widths and arm delays
// =============================================================================
package wb_engine_pkg;
  import wb_pkg::*;

  // ---------------------------------------------------------------------------
  // Widths
  // ---------------------------------------------------------------------------
  localparam int ADV_W = 2;
  localparam int CHIP_LOOK = 3;
  localparam int WORD_BITS = 5;
  localparam int WORD_IDX_W = CHIP_W - WORD_BITS;
  localparam int WORD_FILL_W = WORD_BITS + 1;
  localparam int CODE_ADDR_W = 13;
  localparam int CODE_MULT_W = FRAC_W + 2;
  localparam int DELAY_W = 6;
  localparam int EXT_LEN = DLINE_LEN + BLOCK_SAMPLES;
  localparam int TAG_W = 2;
  localparam int INIT_DEPTH = 3;

  // ---------------------------------------------------------------------------
  // Arm delays in samples (interface specification, section 6.4)
  // ---------------------------------------------------------------------------
  function automatic logic [DELAY_W-1:0] arm_delay(input int num_arms, input int arm,
                                                   input logic [SPACING_W-1:0] el,
                                                   input logic [SPACING_W-1:0] vv);
    logic [DELAY_W-1:0] de;
    logic [DELAY_W-1:0] dv;
    de = DELAY_W'(el);
    dv = DELAY_W'(vv);
    if (num_arms > 3) begin
      case (arm)
        ARM_VE:  return '0;
        ARM_E:   return dv - de;
        ARM_P:   return dv;
        ARM_L:   return dv + de;
        ARM_VL:  return dv + dv;
        default: return dv;
      endcase
    end
    case (arm)
      0:       return '0;
      1:       return de;
      default: return de + de;
    endcase
  endfunction

  function automatic logic [DELAY_W-1:0] prompt_delay(
      input int num_arms, input logic [SPACING_W-1:0] el, input logic [SPACING_W-1:0] vv);
    return (num_arms > 3) ? DELAY_W'(vv) : DELAY_W'(el);
  endfunction

  // the data prompt arm, large build only
  function automatic logic arm_is_data(input int num_arms, input int arm);
    return (num_arms > 3) && (arm == ARM_DP);
  endfunction

endpackage
