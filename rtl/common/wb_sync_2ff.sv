// =============================================================================
// wb_sync_2ff.sv : two-flop synchronizer
// =============================================================================
// A vector is safe to pass only when at most one bit changes between two
// destination edges (a Gray pointer or a held level).
module wb_sync_2ff #(
    parameter int               WIDTH       = 1,
    parameter logic [WIDTH-1:0] RESET_VALUE = '0
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic [WIDTH-1:0] d,
    output logic [WIDTH-1:0] q
);

  (* async_reg = "true" *)logic [WIDTH-1:0] meta;
  (* async_reg = "true" *)logic [WIDTH-1:0] stable;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      meta   <= RESET_VALUE;
      stable <= RESET_VALUE;
    end else begin
      meta   <= d;
      stable <= meta;
    end
  end

  assign q = stable;

endmodule
