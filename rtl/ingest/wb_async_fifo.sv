// =============================================================================
// wb_async_fifo.sv : dual-clock FIFO with Gray pointers
// =============================================================================
// The pointer resets come from the reset handshake, which clears each side
// only while the other side is frozen.
module wb_async_fifo #(
    parameter  int WIDTH  = 16,
    parameter  int DEPTH  = 8,
    localparam int ADDR_W = $clog2(DEPTH),
    localparam int PTR_W  = ADDR_W + 1
) (
    // write domain
    input  logic             wr_clk,
    input  logic             wr_rst_n,
    input  logic             wr_en,
    input  logic [WIDTH-1:0] wr_data,
    output logic             wr_full,

    // read domain
    input  logic             rd_clk,
    input  logic             rd_rst_n,
    input  logic             rd_live,
    input  logic             rd_en,
    output logic [WIDTH-1:0] rd_data,
    output logic             rd_empty
);

  logic [PTR_W-1:0] wr_bin;
  logic [PTR_W-1:0] wr_bin_next;
  logic [PTR_W-1:0] wr_gray;
  logic [PTR_W-1:0] wr_gray_next;
  logic [PTR_W-1:0] rd_gray_sync;
  logic             wr_accept;

  logic [PTR_W-1:0] rd_bin;
  logic [PTR_W-1:0] rd_bin_next;
  logic [PTR_W-1:0] rd_gray;
  logic [PTR_W-1:0] rd_gray_next;
  logic [PTR_W-1:0] wr_gray_sync;
  logic             rd_accept;

  // ---------------------------------------------------------------------------
  // Write side
  // ---------------------------------------------------------------------------
  wb_sync_2ff #(
      .WIDTH(PTR_W)
  ) u_sync_rd_ptr (
      .clk  (wr_clk),
      .rst_n(wr_rst_n),
      .d    (rd_gray),
      .q    (rd_gray_sync)
  );

  assign wr_full      = (wr_gray == {~rd_gray_sync[PTR_W-1-:2], rd_gray_sync[PTR_W-3:0]});
  assign wr_accept    = wr_en && !wr_full;
  assign wr_bin_next  = wr_bin + PTR_W'(wr_accept);
  assign wr_gray_next = wr_bin_next ^ (wr_bin_next >> 1);

  always_ff @(posedge wr_clk) begin
    if (!wr_rst_n) begin
      wr_bin  <= '0;
      wr_gray <= '0;
    end else begin
      wr_bin  <= wr_bin_next;
      wr_gray <= wr_gray_next;
    end
  end

  // ---------------------------------------------------------------------------
  // Read side
  // ---------------------------------------------------------------------------
  wb_sync_2ff #(
      .WIDTH(PTR_W)
  ) u_sync_wr_ptr (
      .clk  (rd_clk),
      .rst_n(rd_rst_n),
      .d    (wr_gray),
      .q    (wr_gray_sync)
  );

  assign rd_empty     = !rd_live || (rd_gray == wr_gray_sync);
  assign rd_accept    = rd_en && !rd_empty;
  assign rd_bin_next  = rd_bin + PTR_W'(rd_accept);
  assign rd_gray_next = rd_bin_next ^ (rd_bin_next >> 1);

  always_ff @(posedge rd_clk) begin
    if (!rd_rst_n) begin
      rd_bin  <= '0;
      rd_gray <= '0;
    end else begin
      rd_bin  <= rd_bin_next;
      rd_gray <= rd_gray_next;
    end
  end

  // ---------------------------------------------------------------------------
  // Storage
  // ---------------------------------------------------------------------------
  // Read across the domains: the word was written at least two read-side
  // edges before its pointer update can be seen here.
  wb_regfile_2clk #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_regfile (
      .wr_clk (wr_clk),
      .wr_en  (wr_accept),
      .wr_addr(wr_bin[ADDR_W-1:0]),
      .wr_data(wr_data),
      .rd_clk (rd_clk),
      .rd_addr(rd_bin[ADDR_W-1:0]),
      .rd_data(rd_data)
  );

endmodule
