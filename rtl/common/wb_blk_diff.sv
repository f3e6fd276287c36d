// =============================================================================
// wb_blk_diff.sv : block index minus head, split at bit 16
// =============================================================================
module wb_blk_diff
  import wb_pkg::*;
#(
    parameter bit REGISTERED = 1'b0
) (
    // used by the registered form only
    /* verilator lint_off UNUSEDSIGNAL */
    input logic clk,
    input logic load,
    /* verilator lint_on UNUSEDSIGNAL */

    input  logic [BLK_IDX_W-1:0] blk,
    input  logic [BLK_IDX_W-1:0] head,
    output logic [BLK_IDX_W-1:0] diff
);

  localparam int HALF_W = BLK_IDX_W / 2;
  localparam int HIGH_W = BLK_IDX_W - HALF_W;

  // The high half is formed for both borrows of the low half and chosen by
  // it, so no full-width borrow chain runs in one cycle. The registered form
  // registers the halves and makes the choice after the register.
  logic [  HALF_W:0] low;
  logic [HIGH_W-1:0] high;
  logic [HIGH_W-1:0] high_borrow;

  assign low         = {1'b0, blk[HALF_W-1:0]} - {1'b0, head[HALF_W-1:0]};
  assign high        = blk[BLK_IDX_W-1:HALF_W] - head[BLK_IDX_W-1:HALF_W];
  assign high_borrow = blk[BLK_IDX_W-1:HALF_W] + ~head[BLK_IDX_W-1:HALF_W];

  if (REGISTERED) begin : g_registered
    logic [  HALF_W:0] low_q;
    logic [HIGH_W-1:0] high_q;
    logic [HIGH_W-1:0] high_borrow_q;

    always_ff @(posedge clk) begin
      if (load) begin
        low_q         <= low;
        high_q        <= high;
        high_borrow_q <= high_borrow;
      end
    end

    assign diff = {low_q[HALF_W] ? high_borrow_q : high_q, low_q[HALF_W-1:0]};
  end else begin : g_comb
    assign diff = {low[HALF_W] ? high_borrow : high, low[HALF_W-1:0]};
  end

endmodule
