// =============================================================================
// wb_chk_reset.sv : checker reset from the unit's first reset on
// =============================================================================
module wb_chk_reset (
    input  logic clk,
    input  logic unit_rst_n,
    output logic rst_n
);

  // A unit takes its reset from a register of the top, which holds no value
  // before the first clk edge, so nothing is checked until the unit's reset
  // has been low at an edge.
  logic reset_seen;

  initial reset_seen = 1'b0;

  always @(posedge clk) if (!unit_rst_n) reset_seen <= 1'b1;

  assign rst_n = unit_rst_n && reset_seen;

endmodule
