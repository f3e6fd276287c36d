// =============================================================================
// wb_sample_ring.sv : sample ring of one band
// =============================================================================
// The register file has no byte lanes, so four blocks are collected into one
// row. The open row is kept in flops and reads of it are served from there.
module wb_sample_ring
  import wb_pkg::*;
(
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic    [  RING_ADDR_W-1:0] head_addr,
    input  logic                        wr_en,
    input  sample_t [BLOCK_SAMPLES-1:0] wr_data,
    input  logic                        rd_en,
    input  logic    [  RING_ADDR_W-1:0] rd_addr,
    output sample_t [BLOCK_SAMPLES-1:0] rd_data
);

  localparam int ROW_BLOCKS = 4;
  localparam int LANE_W = $clog2(ROW_BLOCKS);
  localparam int ROW_ADDR_W = RING_ADDR_W - LANE_W;
  localparam int ROWS = RING_BLOCKS / ROW_BLOCKS;
  localparam int ROW_W = ROW_BLOCKS * BLOCK_W;
  localparam logic [LANE_W-1:0] LAST_LANE = LANE_W'(ROW_BLOCKS - 1);

  logic [    LANE_W-1:0]              head_lane;
  logic [ROW_ADDR_W-1:0]              head_row;
  logic [    LANE_W-1:0]              rd_lane;
  logic [ROW_ADDR_W-1:0]              rd_row;

  logic [ROW_BLOCKS-2:0][BLOCK_W-1:0] open_row;
  logic                               row_wr_en;
  logic [     ROW_W-1:0]              row_wr_data;
  logic                               bypass;
  logic                               ram_rd_en;
  logic [     ROW_W-1:0]              ram_rd_data;

  logic                               rd_valid_q;
  logic                               bypass_q;
  logic [    LANE_W-1:0]              rd_lane_q;
  logic [   BLOCK_W-1:0]              open_data_q;
  logic [   BLOCK_W-1:0]              ram_lane;

  assign {head_row, head_lane} = head_addr;
  assign {rd_row, rd_lane}     = rd_addr;

  // ---------------------------------------------------------------------------
  // Write: open row, then whole-row commit
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    for (int lane = 0; lane < ROW_BLOCKS - 1; lane++) begin
      if (wr_en && (head_lane == LANE_W'(lane))) open_row[lane] <= wr_data;
    end
  end

  assign row_wr_en   = wr_en && (head_lane == LAST_LANE);
  assign row_wr_data = {wr_data, open_row};

  // ---------------------------------------------------------------------------
  // Read
  // ---------------------------------------------------------------------------
  // The macro is read for the open row as well, and the flops answer. This
  // keeps the row compare off the read enable, whose budget is 150 ps.
  assign bypass    = (rd_row == head_row);
  assign ram_rd_en = rd_en;

  wb_ram_1r1w #(
      .DEPTH(ROWS),
      .WIDTH(ROW_W),
      .MACRO("fakeregfile_128x64")
  ) u_ram (
      .clk    (clk),
      .wr_en  (row_wr_en),
      .wr_addr(head_row),
      .wr_data(row_wr_data),
      .rd_en  (ram_rd_en),
      .rd_addr(rd_row),
      .rd_data(ram_rd_data)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) rd_valid_q <= 1'b0;
    else rd_valid_q <= rd_en;
  end

  // Lane 3 of the open row is never readable, so any value serves there.
  always_ff @(posedge clk) begin
    bypass_q    <= bypass;
    rd_lane_q   <= rd_lane;
    open_data_q <= (rd_lane == LAST_LANE) ? open_row[0] : open_row[rd_lane];
  end

  assign ram_lane = ram_rd_data[rd_lane_q*BLOCK_W+:BLOCK_W];

  always_comb begin
    if (!rd_valid_q) rd_data = '0;
    else if (bypass_q) rd_data = open_data_q;
    else rd_data = ram_lane;
  end

endmodule
