// =============================================================================
// wb_meas_chk.sv : measurement unit assertions
// =============================================================================
module wb_meas_chk
  import wb_pkg::*;
#(
    parameter int NUM_CHANNELS = 64
) (
    input logic clk,
    input logic unit_rst_n,

    // measurement state
    input logic                    arm_accept,
    input logic                    armed,
    input logic                    done,
    input logic                    settled,
    input logic [             6:0] armed_cnt,
    input logic [             6:0] written,
    input logic [NUM_CHANNELS-1:0] pending,
    input logic                    choosing,
    input logic [NUM_CHANNELS-1:0] late,
    input logic                    scan_busy,
    input logic                    ev_meas,

    // row writes into the even and odd halves, and the records counted
    input logic [1:0]           row_write,
    input logic [1:0]           row_valid,
    input logic [1:0]           scan_clear,
    input logic [1:0][CH_W-1:0] row,
    input logic [1:0]           rec_count,
    input logic                 scan_write,

    // engine record held while the scan is busy
    input logic            rec_hold,
    input logic            hold_valid,
    input logic [CH_W-1:0] hold_row,
    input logic            hold_write,

    // row reads and the host's turn at the read ports
    input logic [1:0]           row_read,
    input logic [1:0][CH_W-1:0] read_row,
    input logic                 host_turn,
    input logic                 host_read,

    // port copies and the state they copy
    input logic [   BLK_IDX_W-1:0] arm_blk,
    input logic [SAMPLE_OFS_W-1:0] arm_sample,
    input logic [   BLK_IDX_W-1:0] port_blk,
    input logic [SAMPLE_OFS_W-1:0] port_sample,

    // engine and scheduler
    input logic                    code_valid,
    input logic [        CH_W-1:0] code_ch,
    input logic                    rec_valid,
    input logic [        CH_W-1:0] rec_ch,
    input logic                    rec_code_valid,
    input logic [NUM_CHANNELS-1:0] active,

    // register bus
    input logic               req,
    input logic               we,
    input logic [HADDR_W-1:0] addr,
    input logic [       31:0] wdata,
    input logic               done_bus
);

  // Checked reset
  logic rst_n;

  wb_chk_reset u_reset (
      .clk       (clk),
      .unit_rst_n(unit_rst_n),
      .rst_n     (rst_n)
  );

  default clocking cb @(posedge clk);
  endclocking

  // ---------------------------------------------------------------------------
  // Reference sets of the current ARM
  // ---------------------------------------------------------------------------
  // kept at the full channel width so that channel numbers index them directly
  logic [MAX_CHANNELS-1:0] armed_set;
  logic [MAX_CHANNELS-1:0] recorded;
  logic [MAX_CHANNELS-1:0] code_seen;
  logic [MAX_CHANNELS-1:0] pending_all;

  assign pending_all = MAX_CHANNELS'(pending);

  // rows that the scan rewrites, VALID kept only for a record of this ARM
  logic [1:0] row_kept;

  assign row_kept = {2{scan_write}} & scan_clear;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      armed_set <= '0;
      recorded  <= '0;
      code_seen <= '0;
    end else if (arm_accept) begin
      armed_set <= MAX_CHANNELS'(active);
      recorded  <= '0;
      code_seen <= '0;
    end else begin
      for (int h = 0; h < 2; h++) begin
        if (row_write[h] && row_valid[h] && !row_kept[h]) recorded[row[h]] <= 1'b1;
      end
      if (code_valid) code_seen[code_ch] <= 1'b1;
    end
  end

  // Scan cycles since the last ARM. Each engine record that arrives while the
  // scan runs can hold it back by two cycles.
  localparam int PAIRS = NUM_CHANNELS / 2;

  int scan_cycles;
  int scan_records;
  int scan_max;

  always_ff @(posedge clk) begin
    if (!rst_n || arm_accept) begin
      scan_cycles  <= 0;
      scan_records <= 0;
    end else if (scan_busy) begin
      scan_cycles <= scan_cycles + 1;
      if (rec_valid) scan_records <= scan_records + 1;
    end
  end

  assign scan_max = PAIRS + 2 * scan_records + (PAIRS + 2 * scan_records + 6) / 7 + 1;

  // ---------------------------------------------------------------------------
  // Records
  // ---------------------------------------------------------------------------
  for (genvar h = 0; h < 2; h++) begin : g_half
    a_write_armed :
    assert property (disable iff (!rst_n) row_write[h] && row_valid[h] |-> armed)
    else $error("record written while no measurement is armed");

    a_record_once :
    assert property (disable iff (!rst_n) row_write[h] && row_valid[h] && !row_kept[h] |->
                     armed_set[row[h]] && !recorded[row[h]])
    else $error("record of a channel that is not armed or already has one");

    // the scan rewrites a row with VALID set only when the row already has
    // the record of the current ARM
    a_kept_recorded :
    assert property (disable iff (!rst_n) row_write[h] && row_valid[h] && row_kept[h] |->
                     recorded[row[h]])
    else $error("scan kept VALID in a row without a record of the current ARM");
  end

  // the macro leaves a read of the row written in the same cycle undefined
  for (genvar h = 0; h < 2; h++) begin : g_row_collision
    a_no_row_collision :
    assert property (disable iff (!rst_n) row_write[h] && row_read[h] |-> read_row[h] != row[h])
    else $error("record row read in the cycle it is written");
  end

  a_read_moved_once :
  assert property (disable iff (!rst_n) host_turn && !host_read |=> host_read)
  else $error("record read moved by a row write twice running");

  a_port_copies :
  assert property (disable iff (!rst_n) (port_blk == arm_blk) && (port_sample == arm_sample))
  else $error("port register differs from the state it copies");

  a_counted_record :
  assert property (disable iff (!rst_n) 32'(rec_count) <= 32'($countones(
      row_write & row_valid & ~row_kept
  )))
  else $error("record counted without a row write");

  a_pending_set_at_arm :
  assert property (disable iff (!rst_n) !arm_accept |=> (pending_all & ~$past(pending_all)) == '0)
  else $error("pending flag set outside an ARM");

  // the START choice is made once per ARM and takes the channel's flag
  a_start_once :
  assert property (disable iff (!rst_n) !choosing |=> $stable(late))
  else $error("START choice changed outside the cycle after an ARM");

  a_start_not_pending :
  assert property (disable iff (!rst_n) !choosing |-> (pending & late) == '0)
  else $error("START channel still has a pending flag");

  a_pending_armed :
  assert property (disable iff (!rst_n) !arm_accept |-> (pending_all & ~armed_set) == '0)
  else $error("pending flag of a channel that was not armed");

  // the missed record of a stopped channel is written before it can restart
  a_no_enable_pending :
  assert property (disable iff (!rst_n) (active & ~$past(active) & pending) == '0)
  else $error("channel enabled while its measurement is pending");

  // ---------------------------------------------------------------------------
  // Engine latch
  // ---------------------------------------------------------------------------
  a_latch_pending :
  assert property (disable iff (!rst_n) code_valid |-> pending_all[code_ch])
  else $error("code part latched for a channel without a pending flag");

  a_record_event_pending :
  assert property (disable iff (!rst_n) rec_valid |-> pending_all[rec_ch])
  else $error("carrier part latched for a channel without a pending flag");

  a_code_first :
  assert property (disable iff (!rst_n) rec_valid |-> rec_code_valid && code_seen[rec_ch])
  else $error("carrier part latched before the code part");

  a_arm_after_scan :
  assert property (disable iff (!rst_n) arm_accept |-> !scan_busy)
  else $error("ARM accepted while the scan of the previous ARM runs");

  a_scan_bound :
  assert property (disable iff (!rst_n) scan_busy |-> scan_cycles < scan_max)
  else $error("scan after the ARM longer than its bound");

  // ---------------------------------------------------------------------------
  // Engine records and the hold
  // ---------------------------------------------------------------------------
  // A record of a pending channel leaves its row recorded two cycles later,
  // written directly, from the hold, or as the START or missed record that
  // the scan writes into the row in the cycle the record arrives.
  logic            rec_due_q;
  logic            rec_late_q;
  logic            hold_due_q;
  logic [CH_W-1:0] rec_due_ch_q;
  logic [CH_W-1:0] rec_late_ch_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rec_due_q  <= 1'b0;
      rec_late_q <= 1'b0;
      hold_due_q <= 1'b0;
    end else begin
      rec_due_q  <= rec_valid && pending_all[rec_ch] && !arm_accept;
      rec_late_q <= rec_due_q && !arm_accept;
      hold_due_q <= rec_hold;
    end
    rec_due_ch_q  <= rec_ch;
    rec_late_ch_q <= rec_due_ch_q;
  end

  a_record_written :
  assert property (disable iff (!rst_n) rec_late_q |-> recorded[rec_late_ch_q])
  else $error("engine record of a pending channel not written");

  // the held record writes in the cycle after it arrives, into a port that
  // the scan leaves free
  a_hold_loaded :
  assert property (disable iff (!rst_n) hold_valid == hold_due_q)
  else $error("hold register does not follow the records held");

  a_hold_port_free :
  assert property (disable iff (!rst_n) hold_valid |-> !scan_write)
  else $error("held record meets a scan write");

  a_hold_writes :
  assert property (disable iff (!rst_n) hold_valid |-> hold_write && (hold_row == rec_due_ch_q)
                   && (row[hold_row[0]] == hold_row))
  else $error("held record not written into its row");

  a_hold_no_arm :
  assert property (disable iff (!rst_n) hold_valid |-> !arm_accept)
  else $error("ARM accepted while a held record waits");

  // ---------------------------------------------------------------------------
  // Completion
  // ---------------------------------------------------------------------------
  a_written_bound :
  assert property (disable iff (!rst_n) armed && settled |-> written <= armed_cnt)
  else $error("more records than armed channels");

  a_done_count :
  assert property (disable iff (!rst_n) done |-> armed && (written == armed_cnt))
  else $error("done before every armed channel has its record");

  // START records may still be stored by the scan when DONE is set
  a_done_records :
  assert property (disable iff (!rst_n) done && !scan_busy |-> (recorded == armed_set)
                   && (pending_all == '0))
  else $error("done but an armed channel has no record");

  a_done_set :
  assert property (disable iff (!rst_n) armed && settled && !arm_accept
                   && (written == armed_cnt) |=> done)
  else $error("every record written but done not set");

  a_event :
  assert property (disable iff (!rst_n) ev_meas == (done && !$past(done)))
  else $error("measurement event does not follow done");

  // ---------------------------------------------------------------------------
  // Register bus
  // ---------------------------------------------------------------------------
  a_request_hold :
  assert property (disable iff (!rst_n) req && !done_bus |=> req && $stable(
      we
  ) && $stable(
      addr
  ) && $stable(
      wdata
  ))
  else $error("register request changed before done");

  a_done_with_req :
  assert property (disable iff (!rst_n) done_bus |-> req)
  else $error("done without a request");

  a_single_done :
  assert property (disable iff (!rst_n) done_bus |=> !done_bus)
  else $error("two done pulses for one request");

  // the request is removed at the end of its answer cycle
  a_request_removed :
  assert property (disable iff (!rst_n) done_bus |=> !req)
  else $error("request still present in the cycle after its answer");

endmodule
