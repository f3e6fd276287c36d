// =============================================================================
// wb_ingest_chk.sv : sample ingest assertions and FIFO reference model
// =============================================================================
module wb_ingest_chk
  import wb_pkg::*;
#(
    parameter int NUM_BANDS = 2
) (
    input logic clk,
    input logic rst_n,
    input logic adc_clk,
    input logic adc_rst_n,

    input logic                              wr_live,
    input logic                              wr_ptr_rst_n,
    input logic                              fifo_wr_en,
    input logic [NUM_BANDS-1:0][BLOCK_W-1:0] fifo_wr_data,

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
    input logic [  NUM_BANDS-1:0]              ev_overflow
);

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
  assert property (@(posedge clk) disable iff (!rst_n) $past(rst_n) |-> snap_valid == $past(pop_q));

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

endmodule
