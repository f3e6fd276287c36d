// =============================================================================
// wb_ingest_chk.sv : sample ingest assertions and FIFO reference model
// =============================================================================
module wb_ingest_chk
  import wb_pkg::*;
#(
    parameter int NUM_BANDS = 2
) (
    input logic clk,
    input logic unit_rst_n,
    input logic adc_clk,
    input logic adc_rst_n,

    input logic                              wr_live,
    input logic                              wr_ptr_rst_n,
    input logic                              fifo_wr_en,
    input logic [NUM_BANDS-1:0][BLOCK_W-1:0] fifo_wr_data,
    input logic                              fifo_drop,
    input logic                              overflow_req,
    input logic                              overflow_ack_sync,
    input logic                              report_clear_sync,

    input logic                                rd_live,
    input logic                                pop,
    input logic                                pop_q,
    input logic [  NUM_BANDS-1:0]              fifo_empty,
    input logic [  NUM_BANDS-1:0][BLOCK_W-1:0] fifo_rd_data,
    input logic [  BLK_IDX_W-1:0]              head,
    input logic                                snap_valid,
    input logic [  BLK_IDX_W-1:0]              snap_blk,
    input logic                                ring_rd_en,
    input logic [RING_ADDR_W-1:0]              ring_rd_addr,
    input logic [  NUM_BANDS-1:0]              ev_gap,
    input logic [  NUM_BANDS-1:0]              ev_overflow,
    input logic                                overflow_ack
);

  // Checked reset
  logic rst_n;

  wb_chk_reset u_reset (
      .clk       (clk),
      .unit_rst_n(unit_rst_n),
      .rst_n     (rst_n)
  );

  // Longest wait from a dropped word to its event, in ADC cycles while the
  // core clock runs. The bound is that of the overflow bits, which are set one
  // core cycle after the event, so the check is looser by that cycle.
  localparam int OVERFLOW_REPORT_CYCLES = 14;

  typedef logic [NUM_BANDS-1:0][BLOCK_W-1:0] word_t;

  // ---------------------------------------------------------------------------
  // FIFO reference model
  // ---------------------------------------------------------------------------
  // Every accepted write enters one queue for all bands and a pointer clear
  // empties it. A pop must return the oldest entry in every band, which shows
  // that no block is lost, repeated or taken from different ADC cycles.
  // Blocking updates keep the model in event order across both clocks.
  /* verilator lint_off BLKSEQ */
  word_t model[$];
  word_t model_front;
  int    model_count;

  always @(posedge adc_clk) begin
    if (!wr_ptr_rst_n) model.delete();
    else if (fifo_wr_en) model.push_back(fifo_wr_data);
    model_count = model.size();
    if (model_count != 0) model_front = model[0];
  end

  always @(posedge clk) begin
    if (rst_n && pop && (model.size() != 0)) void'(model.pop_front());
    model_count = model.size();
    if (model_count != 0) model_front = model[0];
  end

  /* verilator lint_on BLKSEQ */

  a_pop_matches_model :
  assert property (@(posedge clk) disable iff (!rst_n)
      pop |-> (model_count != 0) && (fifo_rd_data == model_front));

  // ---------------------------------------------------------------------------
  // Handshake and pops
  // ---------------------------------------------------------------------------
  a_write_only_live :
  assert property (@(posedge adc_clk) fifo_wr_en |-> wr_live && adc_rst_n);

  a_pop_only_live :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> rd_live && !(|fifo_empty));

  // The read side goes live only after an adc_clk edge has cleared the write
  // pointer since the last core reset, so a stopped adc_clk keeps it down.
  /* verilator lint_off BLKSEQ */
  bit write_cleared;

  initial write_cleared = 1'b0;

  always @(posedge adc_clk) if (!wr_ptr_rst_n) write_cleared = 1'b1;
  always @(posedge clk) if (!rst_n) write_cleared = 1'b0;
  /* verilator lint_on BLKSEQ */

  a_live_after_write_clear :
  assert property (@(posedge clk) disable iff (!rst_n) rd_live |-> write_cleared);

  // ---------------------------------------------------------------------------
  // Block counter, snapshot and ring
  // ---------------------------------------------------------------------------
  a_head_step :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) |-> head == $past(
      head
  ) + BLK_IDX_W'($past(
      pop_q
  )));

  a_snap_follows_pop :
  assert property (@(posedge clk) disable iff (!rst_n) snap_valid == ($past(
      rst_n
  ) && $past(
      pop_q
  )));

  a_snap_index :
  assert property (@(posedge clk) disable iff (!rst_n) snap_valid |-> snap_blk == head - 1);

  // The block at head is still being collected, and the same address one lap
  // back has been overwritten.
  a_ring_read_behind_head :
  assert property (@(posedge clk) disable iff (!rst_n)
      ring_rd_en |-> ring_rd_addr != head[RING_ADDR_W-1:0]);

  // ---------------------------------------------------------------------------
  // Events
  // ---------------------------------------------------------------------------
  a_gap_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) |ev_gap |=> !(|ev_gap));

  a_gap_all_bands :
  assert property (@(posedge clk) disable iff (!rst_n) (ev_gap == '0) || (&ev_gap));

  a_overflow_all_bands :
  assert property (@(posedge clk) disable iff (!rst_n) (ev_overflow == '0) || (&ev_overflow));

  a_overflow_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) |ev_overflow |=> !(|ev_overflow));

  // ---------------------------------------------------------------------------
  // Overflow report handshake
  // ---------------------------------------------------------------------------
  a_overflow_req_held :
  assert property (@(posedge adc_clk) disable iff (report_clear_sync)
      overflow_req && !overflow_ack_sync |=> overflow_req);

  a_overflow_req_after_ack_low :
  assert property (@(posedge adc_clk) disable iff (report_clear_sync)
      !overflow_req && overflow_ack_sync |=> !overflow_req);

  a_overflow_ack_follows_req :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      overflow_ack
  ) |-> $past(
      overflow_req, 3
  ));

  // Every dropped word is followed by an overflow event. One event covers all
  // words dropped before it. ADC cycles in which the core clock did not tick
  // are not counted, because a held core clock only delays the event. A core
  // reset discards the report, and an ADC reset with its FIFO clear does not.
  /* verilator lint_off BLKSEQ */
  int  clk_ticks;
  bit  report_owed;
  int  report_wait;
  time drop_time;

  initial begin
    clk_ticks   = 0;
    report_owed = 1'b0;
    report_wait = 0;
  end

  always @(posedge adc_clk) begin
    if (report_owed && clk_ticks != 0) report_wait = report_wait + 1;
    clk_ticks = 0;
    if (report_clear_sync) report_owed = 1'b0;
    else if (fifo_drop) begin
      if (!report_owed) report_wait = 0;
      report_owed = 1'b1;
      drop_time   = $time;
    end
  end

  always @(posedge clk) begin
    clk_ticks = clk_ticks + 1;
    if (!rst_n) report_owed = 1'b0;
    else if ((|ev_overflow) && report_owed && (drop_time < $time)) report_owed = 1'b0;
  end
  /* verilator lint_on BLKSEQ */

  a_overflow_reported :
  assert property (@(posedge adc_clk) !report_owed || (report_wait <= OVERFLOW_REPORT_CYCLES));

endmodule
