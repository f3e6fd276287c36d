// =============================================================================
// wb_async_fifo_chk.sv : dual-clock FIFO pointer assertions
// =============================================================================
module wb_async_fifo_chk #(
    parameter  int DEPTH  = 8,
    localparam int ADDR_W = $clog2(DEPTH),
    localparam int PTR_W  = ADDR_W + 1
) (
    input logic             wr_clk,
    input logic             wr_rst_n,
    input logic             wr_accept,
    input logic             wr_full,
    input logic [PTR_W-1:0] wr_bin,
    input logic [PTR_W-1:0] wr_gray,
    input logic [PTR_W-1:0] rd_gray_sync,

    input logic             rd_clk,
    input logic             rd_rst_n,
    input logic             rd_live,
    input logic             rd_accept,
    input logic             rd_empty,
    input logic [PTR_W-1:0] rd_bin,
    input logic [PTR_W-1:0] rd_gray,
    input logic [PTR_W-1:0] wr_gray_sync
);

  function automatic logic [PTR_W-1:0] gray_to_bin(logic [PTR_W-1:0] gray);
    logic [PTR_W-1:0] bin;
    bin[PTR_W-1] = gray[PTR_W-1];
    for (int i = PTR_W - 2; i >= 0; i--) bin[i] = bin[i+1] ^ gray[i];
    return bin;
  endfunction

  // The pointers are only defined after their first clear by the handshake.
  logic wr_cleared;
  logic rd_cleared;

  initial begin
    wr_cleared = 1'b0;
    rd_cleared = 1'b0;
  end

  always @(posedge wr_clk) if (!wr_rst_n) wr_cleared <= 1'b1;

  // The core reset reaches the read side through a register of the top, so at
  // the first rd_clk edge the handshake still runs from its power-on state and
  // can clear the read pointer and go live at once. A clear counts from the
  // second edge on, by which the core reset holds the handshake.
  logic rd_edge_seen;

  initial rd_edge_seen = 1'b0;

  always @(posedge rd_clk) begin
    rd_edge_seen <= 1'b1;
    if (!rd_rst_n && rd_edge_seen) rd_cleared <= 1'b1;
  end

  // The synchronized read pointer is defined two write clocks after the read
  // side's first clear, and random before that.
  int wr_settle;

  initial wr_settle = 0;

  always @(posedge wr_clk) begin
    if (!rd_cleared) wr_settle <= 0;
    else if (wr_settle < 3) wr_settle <= wr_settle + 1;
  end

  // ---------------------------------------------------------------------------
  // Write side
  // ---------------------------------------------------------------------------
  a_wr_gray_code :
  assert property (@(posedge wr_clk) disable iff (!wr_cleared) wr_gray == (wr_bin ^ (wr_bin >> 1)));

  a_wr_gray_step :
  assert property (@(posedge wr_clk) disable iff (!wr_rst_n || !wr_cleared) $past(
      wr_rst_n
  ) |-> $countones(
      wr_gray ^ $past(wr_gray)
  ) <= 1);

  a_wr_not_full :
  assert property (@(posedge wr_clk) disable iff (!wr_rst_n || !wr_cleared) wr_accept |-> !wr_full);

  a_wr_occupancy :
  assert property (@(posedge wr_clk) disable iff (!wr_rst_n || !wr_cleared || wr_settle < 3)
      (PTR_W'(wr_bin - gray_to_bin(
      rd_gray_sync
  ))) <= PTR_W'(DEPTH));

  // The read pointer may only be cleared while the write side is cleared too.
  a_wr_rd_ptr_forward :
  assert property (@(posedge wr_clk) disable iff (!wr_rst_n || !wr_cleared) $past(
      wr_rst_n
  ) |-> (PTR_W'(rd_bin - $past(
      rd_bin
  ))) <= PTR_W'(DEPTH));

  // The same order holds for the read pointer as the write side sees it.
  a_wr_rd_sync_behind :
  assert property (@(posedge wr_clk) disable iff (!wr_rst_n || !wr_cleared || wr_settle < 3)
      (PTR_W'(rd_bin - gray_to_bin(
      rd_gray_sync
  ))) <= PTR_W'(DEPTH));

  a_wr_rd_sync_forward :
  assert property (@(posedge wr_clk) disable iff (!wr_rst_n || !wr_cleared || wr_settle < 3) $past(
      wr_rst_n
  ) |-> (PTR_W'(gray_to_bin(
      rd_gray_sync
  ) - gray_to_bin(
      $past(rd_gray_sync)
  ))) <= PTR_W'(DEPTH));

  // ---------------------------------------------------------------------------
  // Read side
  // ---------------------------------------------------------------------------
  a_rd_gray_code :
  assert property (@(posedge rd_clk) disable iff (!rd_cleared) rd_gray == (rd_bin ^ (rd_bin >> 1)));

  a_rd_gray_step :
  assert property (@(posedge rd_clk) disable iff (!rd_rst_n || !rd_cleared) $past(
      rd_rst_n
  ) |-> $countones(
      rd_gray ^ $past(rd_gray)
  ) <= 1);

  a_rd_not_empty :
  assert property (@(posedge rd_clk) disable iff (!rd_rst_n || !rd_cleared) rd_accept |-> !rd_empty && rd_live);

  a_rd_occupancy :
  assert property (@(posedge rd_clk) disable iff (!rd_rst_n || !rd_cleared)
      rd_live |-> (PTR_W'(gray_to_bin(
      wr_gray_sync
  ) - rd_bin)) <= PTR_W'(DEPTH));

  // A held or slow read clock can see the Gray pointer move many steps
  // between two samples, so only the order is checked. The synchronized
  // pointer is a value the write pointer has held, no later than it and no
  // earlier than the last one seen.
  a_rd_wr_sync_behind :
  assert property (@(posedge rd_clk) disable iff (!rd_rst_n || !rd_cleared)
      rd_live |-> (PTR_W'(wr_bin - gray_to_bin(
      wr_gray_sync
  ))) <= PTR_W'(DEPTH));

  a_rd_wr_sync_forward :
  assert property (@(posedge rd_clk) disable iff (!rd_rst_n || !rd_cleared) rd_live && $past(
      rd_live
  ) |-> (PTR_W'(gray_to_bin(
      wr_gray_sync
  ) - gray_to_bin(
      $past(wr_gray_sync)
  ))) <= PTR_W'(DEPTH));

endmodule
