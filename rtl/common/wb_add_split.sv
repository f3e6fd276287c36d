// =============================================================================
// wb_add_split.sv : adder in pieces with carry select
// =============================================================================
module wb_add_split #(
    parameter int WIDTH   = 32,
    parameter int PIECE_W = 16
) (
    input  logic [WIDTH-1:0] a,
    input  logic [WIDTH-1:0] b,
    input  logic             carry_in,
    output logic [WIDTH-1:0] sum,
    output logic             carry_out
);

  localparam int PIECES = (WIDTH + PIECE_W - 1) / PIECE_W;

  logic [PIECES:0] carry;

  assign carry[0] = carry_in;

  // The lowest piece takes the carry in. Every upper piece is added for both
  // carries and chosen by the carry of the piece below, so the longest carry
  // chain is one piece wide.
  for (genvar p = 0; p < PIECES; p++) begin : g_piece
    localparam int LSB = p * PIECE_W;
    localparam int W = (p == PIECES - 1) ? WIDTH - LSB : PIECE_W;

    if (p == 0) begin : g_low
      logic [W:0] total;

      assign total       = {1'b0, a[LSB+:W]} + {1'b0, b[LSB+:W]} + (W + 1)'(carry_in);
      assign sum[LSB+:W] = total[W-1:0];
      assign carry[p+1]  = total[W];
    end else begin : g_high
      logic [W:0] total_zero;
      logic [W:0] total_one;

      assign total_zero  = {1'b0, a[LSB+:W]} + {1'b0, b[LSB+:W]};
      assign total_one   = {1'b0, a[LSB+:W]} + {1'b0, b[LSB+:W]} + (W + 1)'(1);
      assign sum[LSB+:W] = carry[p] ? total_one[W-1:0] : total_zero[W-1:0];
      assign carry[p+1]  = carry[p] ? total_one[W] : total_zero[W];
    end
  end

  assign carry_out = carry[PIECES];

endmodule
