// =============================================================================
// wb_dump_stream_chk.sv : record buffer ordering assertions
// =============================================================================
module wb_dump_stream_chk
  import wb_pkg::*;
#(
    parameter int NUM_CHANNELS = 64
) (
    input logic clk,
    input logic unit_rst_n,

    // record write
    input logic            wr_valid,
    input logic [CH_W-1:0] wr_ch,
    input logic            wr_half,

    // host read
    input logic            rd_req,
    input logic            rd_grant,
    input logic            rd_first,
    input logic [CH_W-1:0] rd_ch,
    input logic            rd_half,
    input logic            latch_valid_q,
    input logic [CH_W-1:0] latch_ch_q,
    input logic            latch_half_q,

    // loop assist read
    input logic            loop_req,
    input logic [CH_W-1:0] loop_ch,
    input logic            loop_grant,

    // buffers
    input logic [             1:0]           ram_we,
    input logic [             1:0]           ram_re,
    input logic [             1:0][CH_W-1:0] ram_rd_addr,
    input logic [NUM_CHANNELS-1:0]           visible_q,
    input logic [NUM_CHANNELS-1:0]           ready_q
);

  // Checked reset
  logic rst_n;

  wb_chk_reset u_reset (
      .clk       (clk),
      .unit_rst_n(unit_rst_n),
      .rst_n     (rst_n)
  );

  localparam int HALVES = 2;

  default clocking cb @(posedge clk);
  endclocking

  logic [MAX_CHANNELS-1:0]           visible_all;
  logic [      HALVES-1:0]           we_prev;
  logic [      HALVES-1:0][CH_W-1:0] wr_ch_prev;

  assign visible_all = MAX_CHANNELS'(visible_q);

  always_ff @(posedge clk) begin
    we_prev    <= ram_we;
    wr_ch_prev <= {HALVES{wr_ch}};
  end

  // ---------------------------------------------------------------------------
  // Writes and reads
  // ---------------------------------------------------------------------------
  a_channel_range :
  assert property (disable iff (!rst_n) wr_valid |-> 32'(wr_ch) < NUM_CHANNELS)
  else $error("record for a channel the build lacks");

  a_loop_range :
  assert property (disable iff (!rst_n) loop_req |-> 32'(loop_ch) < NUM_CHANNELS)
  else $error("loop record read for a channel the build lacks");

  a_one_write :
  assert property (disable iff (!rst_n) $onehot0(ram_we) && (wr_valid == |ram_we))
  else $error("record not written to exactly one half");

  a_latched_half :
  assert property (disable iff (!rst_n) rd_grant && !rd_first && latch_valid_q
      && (latch_ch_q == rd_ch) |-> rd_half == latch_half_q)
  else $error("later record word read from another half");

  a_loop_visible :
  assert property (disable iff (!rst_n) loop_grant |-> ram_re[visible_all[loop_ch]]
      && (ram_rd_addr[visible_all[loop_ch]] == loop_ch))
  else $error("loop record read from the hidden half");

  a_write_hidden :
  assert property (disable iff (!rst_n) wr_valid |-> ram_we[wr_half]
      && (visible_all[wr_ch] != wr_half))
  else $error("record written into the visible half");

  for (genvar half = 0; half < HALVES; half++) begin : g_half
    a_no_row_collision :
    assert property (disable iff (!rst_n) ram_we[half] && ram_re[half] |->
        ram_rd_addr[half] != wr_ch)
    else $error("record row read in the cycle it is written");
  end

  // ---------------------------------------------------------------------------
  // Read slots
  // ---------------------------------------------------------------------------
  a_host_one_slot :
  assert property (disable iff (!rst_n) rd_req |=> !rd_req)
  else $error("host record read in its slot for two cycles running");

  a_host_refused_on_write :
  assert property (disable iff (!rst_n) rd_req && !rd_grant |-> wr_valid && (wr_ch == rd_ch)
      && (wr_half == rd_half))
  else $error("host record read refused without a write of its row");

  a_loop_one_cycle :
  assert property (disable iff (!rst_n) loop_req && !loop_grant |=> loop_grant)
  else $error("loop record read waited more than one cycle");

  a_loop_hold :
  assert property (disable iff (!rst_n) loop_req && !loop_grant |=> loop_req && $stable(loop_ch))
  else $error("loop record request dropped or changed before the grant");

  // ---------------------------------------------------------------------------
  // Write, then flip, then ready
  // ---------------------------------------------------------------------------
  for (genvar ch = 0; ch < NUM_CHANNELS; ch++) begin : g_channel
    // A reset clears the visible half, which is no flip.
    a_flip_after_write :
    assert property (disable iff (!rst_n) $past(
        rst_n
    ) && $changed(
        visible_q[ch]
    ) |-> we_prev[visible_q[ch]] && (wr_ch_prev[visible_q[ch]] == CH_W'(ch)))
    else $error("half made visible without a record written into it");

    a_ready_after_flip :
    assert property (disable iff (!rst_n) $rose(ready_q[ch]) |-> $changed(visible_q[ch]))
    else $error("ready flag set without a flip");
  end

endmodule
