// =============================================================================
// wb_port_reg.sv : register copy that drives a block port
// =============================================================================
// A copy of a register is kept as a module of its own in synthesis, because
// Yosys merges flip-flops with equal inputs, and the merged flop would drive
// the port and the block's own logic together.
(* keep_hierarchy *)
module wb_port_reg #(
    parameter int               WIDTH       = 1,
    parameter bit               HAS_RESET   = 1'b1,
    parameter bit               HAS_ENABLE  = 1'b1,
    parameter logic [WIDTH-1:0] RESET_VALUE = '0
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             en,
    input  logic [WIDTH-1:0] d,
    output logic [WIDTH-1:0] q
);

  // A constant enable at the instance does not reach into the kept module, so
  // a copy loaded in every cycle is built without it. The hold mux would
  // stay, and the flop would feed logic besides its port.
  logic load;

  if (HAS_ENABLE) begin : g_enable
    assign load = en;
  end else begin : g_no_enable
    /* verilator lint_off UNUSEDSIGNAL */
    logic unused_en;
    assign unused_en = en;
    /* verilator lint_on UNUSEDSIGNAL */

    assign load = 1'b1;
  end

  if (HAS_RESET) begin : g_reset
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        q <= RESET_VALUE;
      end else if (load) begin
        q <= d;
      end
    end
  end else begin : g_no_reset
    // datapath copy; rst_n is unused
    /* verilator lint_off UNUSEDSIGNAL */
    logic unused_rst_n;
    assign unused_rst_n = rst_n;
    /* verilator lint_on UNUSEDSIGNAL */

    always_ff @(posedge clk) begin
      if (load) begin
        q <= d;
      end
    end
  end

endmodule
