// =============================================================================
// tb_engine_ring.sv : sample ring model for the engine testbench
// =============================================================================
module tb_engine_ring
  import wb_pkg::*;
#(
    parameter int NUM_BANDS = 2
) (
    input logic                clk,
          wb_ring_rd_if.ingest ring
);

  logic [BLOCK_W-1:0] mem[NUM_BANDS][RING_BLOCKS];

  // written by the testbench between clock edges
  function automatic void put(input int band, input logic [BLK_IDX_W-1:0] blk,
                              input logic [BLOCK_W-1:0] word);
    mem[band][blk[RING_ADDR_W-1:0]] = word;
  endfunction

  always_ff @(posedge clk) begin
    if (ring.rd_en) begin
      ring.rd_data <= mem[int'(ring.rd_band)%NUM_BANDS][ring.rd_addr];
    end
  end

endmodule
