// =============================================================================
// wb_regfile_2clk.sv : two-clock register-file wrapper
// =============================================================================
// The read is combinational from rd_addr, as in a flip-flop register file, so
// a word can be read on rd_clk once it has settled after its wr_clk edge.
module wb_regfile_2clk #(
    parameter  int DEPTH  = 8,
    parameter  int WIDTH  = 16,
    localparam int ADDR_W = $clog2(DEPTH)
) (
    // write port
    input logic              wr_clk,
    input logic              wr_en,
    input logic [ADDR_W-1:0] wr_addr,
    input logic [ WIDTH-1:0] wr_data,

    // read port
    // The flip-flop array has no read register, so it does not use rd_clk.
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic              rd_clk,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic [ADDR_W-1:0] rd_addr,
    output logic [ WIDTH-1:0] rd_data
);

  // ---------------------------------------------------------------------------
  // Flip-flop array
  // ---------------------------------------------------------------------------
  logic [WIDTH-1:0] mem[DEPTH];

  always_ff @(posedge wr_clk) begin
    if (wr_en) mem[wr_addr] <= wr_data;
  end

  assign rd_data = mem[rd_addr];

endmodule
