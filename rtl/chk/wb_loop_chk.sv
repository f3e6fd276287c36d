// =============================================================================
// wb_loop_chk.sv : loop assist assertions
// =============================================================================
module wb_loop_chk
  import wb_pkg::*;
#(
    parameter  int NUM_CHANNELS = 64,
    localparam int COUNT_W      = $clog2(NUM_CHANNELS + 1)
) (
    input logic clk,
    input logic unit_rst_n,

    // requests
    input logic            req_valid,
    input logic [CH_W-1:0] req_ch,
    input logic            done_valid,
    input logic [CH_W-1:0] done_ch,

    // queue and sequencer
    input logic               pop,
    input logic               pop_valid,
    input logic [COUNT_W-1:0] count,
    input logic               fetch,
    input logic               drop,
    input logic               reading,
    input logic               writing,
    input logic               idle,
    input logic               update_end,
    input logic               hw_mode,

    // bank ports
    input logic                  rate_req,
    input logic                  rate_we,
    input logic [      CH_W-1:0] rate_ch,
    input logic [RATE_ROW_W-1:0] rate_wdata,
    input logic                  rate_gnt,
    input logic                  rate_rvalid,
    input logic                  loop_req,
    input logic                  loop_we,
    input logic [      CH_W-1:0] loop_ch,
    input logic [LOOP_ROW_W-1:0] loop_wdata,
    input logic                  loop_gnt,
    input logic                  loop_rvalid,

    // record port
    input logic            rec_req,
    input logic [CH_W-1:0] rec_ch,
    input logic            rec_gnt,
    input logic            rec_rvalid,

    // request registers and their sources
    input logic rate_pending,
    input logic loop_pending,
    input logic rec_pending,
    input logic rate_gnt_q,
    input logic loop_gnt_q,
    input logic rec_gnt_q,

    // CORDIC
    input logic cordic_start,
    input logic cordic_busy,
    input logic cordic_last,

    // divider
    input logic divide_start,
    input logic divide_busy,

    // integrators at their clamp steps
    input logic                           accel_check,
    input logic                           freq_check,
    input logic                           carr_check,
    input logic                           code_check,
    input logic                           out_check,
    input logic                           sum_fits_48,
    input logic                           sum_fits_32,
    input logic                           code_fits,
    input logic signed [LOOP_ACCEL_W-1:0] accel,
    input logic signed [  LOOP_INT_W-1:0] freq,
    input logic signed [  LOOP_INT_W-1:0] code,
    input logic        [  LOOP_SAT_W-1:0] sat,
    input logic                           core_busy,
    input logic                           sat_load
);

  // Checked reset
  logic rst_n;

  wb_chk_reset u_reset (
      .clk       (clk),
      .unit_rst_n(unit_rst_n),
      .rst_n     (rst_n)
  );

  localparam logic signed [LOOP_INT_W-1:0] INT_MAX = {1'b0, {(LOOP_INT_W - 1) {1'b1}}};
  localparam logic signed [LOOP_INT_W-1:0] INT_MIN = {1'b1, {(LOOP_INT_W - 1) {1'b0}}};
  localparam logic signed [LOOP_ACCEL_W-1:0] ACCEL_MAX = {1'b0, {(LOOP_ACCEL_W - 1) {1'b1}}};
  localparam logic signed [LOOP_ACCEL_W-1:0] ACCEL_MIN = {1'b1, {(LOOP_ACCEL_W - 1) {1'b0}}};

  default clocking cb @(posedge clk);
  endclocking

  // ---------------------------------------------------------------------------
  // Channels with a request, queued or in service
  // ---------------------------------------------------------------------------
  // indexed by the full channel field, so sized for the largest build
  logic [MAX_CHANNELS-1:0] pending_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pending_q <= '0;
    end else begin
      for (int c = 0; c < MAX_CHANNELS; c++) begin
        if (req_valid && (req_ch == CH_W'(c))) pending_q[c] <= 1'b1;
        else if (done_valid && (done_ch == CH_W'(c))) pending_q[c] <= 1'b0;
      end
    end
  end

  a_one_request :
  assert property (disable iff (!rst_n) req_valid |-> !pending_q[req_ch])
  else $error("second loop request of channel %0d", req_ch);

  a_request_channel :
  assert property (disable iff (!rst_n) req_valid |-> (32'(req_ch) < NUM_CHANNELS))
  else $error("loop request for a channel the build lacks");

  a_done_pending :
  assert property (disable iff (!rst_n) done_valid |-> pending_q[done_ch])
  else $error("loop done for channel %0d without a request", done_ch);

  // ---------------------------------------------------------------------------
  // Queue
  // ---------------------------------------------------------------------------
  a_no_overflow :
  assert property (disable iff (!rst_n) req_valid |-> (32'(count) < NUM_CHANNELS) || pop)
  else $error("loop queue overflow");

  a_no_underflow :
  assert property (disable iff (!rst_n) pop |-> (count != '0))
  else $error("loop queue popped while empty");

  a_count_bound :
  assert property (disable iff (!rst_n) 32'(count) <= NUM_CHANNELS)
  else $error("loop queue holds more entries than channels");

  a_count_pending :
  assert property (disable iff (!rst_n) 32'(count) <= $countones(pending_q))
  else $error("loop queue holds an entry of a channel without a request");

  a_pop_data :
  assert property (disable iff (!rst_n) pop |=> pop_valid && fetch)
  else $error("popped entry not taken");

  // ---------------------------------------------------------------------------
  // Dropped and software-loop requests
  // ---------------------------------------------------------------------------
  a_drop_at_once :
  assert property (disable iff (!rst_n) fetch && pop_valid && drop |=> idle && done_valid)
  else $error("dropped request not finished at once");

  a_serve_running :
  assert property (disable iff (!rst_n) fetch && pop_valid && !drop |=> reading)
  else $error("request of a running channel not served");

  a_write_hw_only :
  assert property (disable iff (!rst_n) (rate_req && rate_we) || (loop_req && loop_we)
                   |-> writing && hw_mode)
  else $error("row write outside a hardware-loop update");

  a_read_not_writing :
  assert property (disable iff (!rst_n) (rate_req && !rate_we) || (loop_req && !loop_we) || rec_req
                   |-> reading)
  else $error("row or record read outside the read phase");

  // ---------------------------------------------------------------------------
  // Bank and record handshakes
  // ---------------------------------------------------------------------------
  a_rate_hold :
  assert property (disable iff (!rst_n) rate_req && !rate_gnt |=> rate_req && $stable(
      rate_we
  ) && $stable(
      rate_ch
  ) && (!rate_we || $stable(
      rate_wdata
  )))
  else $error("rate row request changed before its grant");

  a_loop_hold :
  assert property (disable iff (!rst_n) loop_req && !loop_gnt |=> loop_req && $stable(
      loop_we
  ) && $stable(
      loop_ch
  ) && (!loop_we || $stable(
      loop_wdata
  )))
  else $error("loop row request changed before its grant");

  a_rec_hold :
  assert property (disable iff (!rst_n) rec_req && !rec_gnt |=> rec_req && $stable(rec_ch))
  else $error("record request changed before its grant");

  // The requests are registers of their own, so they must match the pending
  // flags and the registered grants they once were decoded from.
  a_rate_req_register :
  assert property (disable iff (!rst_n) rate_req == (rate_pending && !rate_gnt_q))
  else $error("rate row request register out of step");

  a_loop_req_register :
  assert property (disable iff (!rst_n) loop_req == (loop_pending && !loop_gnt_q))
  else $error("loop row request register out of step");

  a_rec_req_register :
  assert property (disable iff (!rst_n) rec_req == (rec_pending && !rec_gnt_q))
  else $error("record request register out of step");

  a_rate_gnt :
  assert property (disable iff (!rst_n) rate_gnt |-> rate_req)
  else $error("rate row grant without a request");

  a_loop_gnt :
  assert property (disable iff (!rst_n) loop_gnt |-> loop_req)
  else $error("loop row grant without a request");

  a_rec_gnt :
  assert property (disable iff (!rst_n) rec_gnt |-> rec_req)
  else $error("record grant without a request");

  a_rate_rvalid :
  assert property (disable iff (!rst_n) rate_rvalid |-> $past(rate_gnt && !rate_we))
  else $error("rate row data without a read grant");

  a_loop_rvalid :
  assert property (disable iff (!rst_n) loop_rvalid |-> $past(loop_gnt && !loop_we))
  else $error("loop row data without a read grant");

  a_rec_rvalid :
  assert property (disable iff (!rst_n) rec_rvalid == ($past(rst_n) && $past(rec_gnt)))
  else $error("record data not exactly one cycle after its grant");

  a_one_read :
  assert property (disable iff (!rst_n) rec_gnt |=> !rec_req)
  else $error("record read again after its grant");

  // ---------------------------------------------------------------------------
  // Update time
  // ---------------------------------------------------------------------------
  localparam int UPDATE_BOUND = 120;

  logic [7:0] since_pop_q;

  always_ff @(posedge clk) begin
    if (!rst_n || pop) since_pop_q <= '0;
    else if (since_pop_q != '1) since_pop_q <= since_pop_q + 8'd1;
  end

  a_update_time :
  assert property (disable iff (!rst_n) update_end |-> (32'(since_pop_q) <= UPDATE_BOUND))
  else $error("update took %0d cycles", since_pop_q);

  // ---------------------------------------------------------------------------
  // CORDIC
  // ---------------------------------------------------------------------------
  a_cordic_iterations :
  assert property (disable iff (!rst_n) cordic_start |=> cordic_busy [* 16] ##1
                   (!cordic_busy || $past(
      cordic_start
  )))
  else $error("CORDIC run not exactly 16 iterations");

  a_cordic_last :
  assert property (disable iff (!rst_n) cordic_start |-> ##16 cordic_last)
  else $error("CORDIC last iteration out of place");

  a_cordic_idle_start :
  assert property (disable iff (!rst_n) cordic_start |-> !cordic_busy || cordic_last)
  else $error("CORDIC started while running");

  a_divide_idle_start :
  assert property (disable iff (!rst_n) divide_start |-> !divide_busy)
  else $error("divider started while running");

  a_divide_iterations :
  assert property (disable iff (!rst_n) divide_start |=> divide_busy [* 16] ##1 !divide_busy)
  else $error("division not exactly 16 steps");

  a_cordic_in_update :
  assert property (disable iff (!rst_n) cordic_start |-> core_busy)
  else $error("CORDIC started outside an update");

  // ---------------------------------------------------------------------------
  // Integrators
  // ---------------------------------------------------------------------------
  a_accel_clamp :
  assert property (disable iff (!rst_n) accel_check && !sum_fits_32
                   |=> ((accel == ACCEL_MAX) || (accel == ACCEL_MIN)) && sat[SAT_ACCEL])
  else $error("int_accel overflow not clamped");

  a_freq_clamp :
  assert property (disable iff (!rst_n) freq_check && !sum_fits_48
                   |=> ((freq == INT_MAX) || (freq == INT_MIN)) && sat[SAT_FREQ])
  else $error("int_freq overflow not clamped");

  a_carr_clamp :
  assert property (disable iff (!rst_n) carr_check && !sum_fits_48 |=> sat[SAT_FREQ])
  else $error("carrier output clamp without its sticky bit");

  a_code_clamp :
  assert property (disable iff (!rst_n) code_check && !code_fits
                   |=> ((code == INT_MAX) || (code == INT_MIN)) && sat[SAT_CODE])
  else $error("int_code overflow not clamped");

  a_out_clamp :
  assert property (disable iff (!rst_n) out_check && !sum_fits_48 |=> sat[SAT_CODE])
  else $error("code output clamp without its sticky bit");

  a_sat_sticky :
  assert property (disable iff (!rst_n) core_busy && !sat_load |=> (sat & $past(sat)) == $past(sat))
  else $error("sticky saturation bit cleared during an update");

endmodule
