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
  logic                               ram_rd_en;
  logic [     ROW_W-1:0]              ram_rd_data;

  logic                               rd_open;
  logic [ROW_BLOCKS-1:0]              lane_en_q;
  logic                               open_en_q;
  logic [   BLOCK_W-1:0]              open_data_q;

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
  // The macro is read for the open row as well. The row compare and the lane
  // decode are taken into one-hot enables at the read edge, so the read data
  // leaves the block through one AND-OR level after the macro.
  assign ram_rd_en   = rd_en;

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

  assign rd_open = (rd_row == head_row);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lane_en_q <= '0;
      open_en_q <= 1'b0;
    end else begin
      for (int lane = 0; lane < ROW_BLOCKS; lane++) begin
        lane_en_q[lane] <= rd_en && !rd_open && (rd_lane == LANE_W'(lane));
      end
      open_en_q <= rd_en && rd_open;
    end
  end

  // A readable lane of the open row lies below the head lane, and the write
  // at the read edge goes to the head lane, so the lane is taken at the read
  // edge. Lane 3 of the open row is never readable, so any value serves there.
  always_ff @(posedge clk) begin
    open_data_q <= (rd_lane == LAST_LANE) ? open_row[0] : open_row[rd_lane];
  end

  always_comb begin
    rd_data = open_data_q & {BLOCK_W{open_en_q}};
    for (int lane = 0; lane < ROW_BLOCKS; lane++) begin
      rd_data = rd_data | (ram_rd_data[lane*BLOCK_W+:BLOCK_W] & {BLOCK_W{lane_en_q[lane]}});
    end
  end

endmodule
