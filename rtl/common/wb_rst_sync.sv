// =============================================================================
// wb_rst_sync.sv : reset handshake between FIFO write and read domains
// =============================================================================
// Neither side resets its pointer while the other side can still use it. The
// read side freezes first, requests a clear and waits for the write side to
// acknowledge it, then clears its own pointer and goes live. A reset of the
// write domain is reported to the read side, which then runs the same clear.
module wb_rst_sync (
    // read domain
    input  logic rd_clk,
    input  logic rd_rst_n,
    output logic rd_ptr_rst_n,
    output logic rd_live,
    output logic rd_peer_reset,
    output logic rd_peer_live,
    output logic rd_peer_ready,

    // write domain
    input  logic wr_clk,
    input  logic wr_rst_n,
    output logic wr_ptr_rst_n,
    output logic wr_live
);

  typedef enum logic [1:0] {
    HS_ACK_LOW = 2'd0,
    HS_REQUEST = 2'd1,
    HS_CLEAR   = 2'd2,
    HS_RUN     = 2'd3
  } hs_state_e;

  hs_state_e state;
  hs_state_e state_next;
  logic      clear_req;
  logic      ack_sync;
  logic      down_sync;

  logic      req_sync;
  logic      clear_ack;
  logic      wr_down;

  // ---------------------------------------------------------------------------
  // Read domain
  // ---------------------------------------------------------------------------
  // Reset to acknowledge high and write side down, because the write-side
  // flops are unknown until adc_rst_n has been low at an adc_clk edge. A
  // stopped adc_clk then never lets the read side clear and go live.
  wb_sync_2ff #(
      .WIDTH      (2),
      .RESET_VALUE(2'b11)
  ) u_sync_rd (
      .clk  (rd_clk),
      .rst_n(rd_rst_n),
      .d    ({clear_ack, wr_down}),
      .q    ({ack_sync, down_sync})
  );

  // A new request waits for the previous acknowledge to drop, so a stale
  // acknowledge is never taken for the write pointer being clear.
  always_comb begin
    state_next = state;
    case (state)
      HS_ACK_LOW: if (!ack_sync) state_next = HS_REQUEST;
      HS_REQUEST: if (ack_sync) state_next = HS_CLEAR;
      HS_CLEAR:   if (ack_sync && !down_sync) state_next = HS_RUN;
      HS_RUN:     if (down_sync) state_next = HS_ACK_LOW;
      default:    state_next = HS_ACK_LOW;
    endcase
  end

  always_ff @(posedge rd_clk) begin
    if (!rd_rst_n) begin
      state     <= HS_ACK_LOW;
      clear_req <= 1'b0;
    end else begin
      state     <= state_next;
      clear_req <= (state_next == HS_REQUEST) || (state_next == HS_CLEAR);
    end
  end

  assign rd_ptr_rst_n  = (state != HS_CLEAR);
  assign rd_live       = (state == HS_RUN);
  assign rd_peer_reset = (state == HS_RUN) && down_sync;

  // The write side is known to be live once the acknowledge has dropped after
  // the release, because the write domain clears it only when its request
  // synchronizer is low again.
  // rd_peer_ready is a copy for a status port, so that rd_peer_live stays off
  // the block boundary.
  logic peer_live_next;

  assign peer_live_next = (state == HS_RUN) && !ack_sync && !down_sync;

  always_ff @(posedge rd_clk) begin
    if (!rd_rst_n) rd_peer_live <= 1'b0;
    else rd_peer_live <= peer_live_next;
  end

  wb_port_reg #(
      .HAS_ENABLE(1'b0)
  ) u_peer_ready (
      .clk  (rd_clk),
      .rst_n(rd_rst_n),
      .en   (1'b1),
      .d    (peer_live_next),
      .q    (rd_peer_ready)
  );

  // ---------------------------------------------------------------------------
  // Write domain
  // ---------------------------------------------------------------------------
  // The request synchronizer resets to 0 because a write-domain reset must not
  // clear the write pointer while the read side is still live.
  wb_sync_2ff #(
      .WIDTH      (1),
      .RESET_VALUE(1'b0)
  ) u_sync_wr (
      .clk  (wr_clk),
      .rst_n(wr_rst_n),
      .d    (clear_req),
      .q    (req_sync)
  );

  always_ff @(posedge wr_clk) begin
    if (!wr_rst_n) begin
      clear_ack <= 1'b0;
      wr_down   <= 1'b1;
    end else begin
      clear_ack <= req_sync;
      wr_down   <= wr_down && !clear_ack;
    end
  end

  assign wr_ptr_rst_n = !req_sync;
  assign wr_live      = wr_rst_n && !wr_down && !clear_ack && !req_sync;

endmodule
