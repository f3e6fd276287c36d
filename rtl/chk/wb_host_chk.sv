// =============================================================================
// wb_host_chk.sv : AHB-Lite and register bus assertions
// =============================================================================
module wb_host_chk
  import wb_pkg::*;
  import wb_regs_pkg::*;
#(
    parameter int NUM_BANDS = 2,
    parameter int UNITS     = 6
) (
    input logic clk,
    input logic unit_rst_n,

    // AHB-Lite
    input logic        HSEL,
    // NONSEQ and SEQ are both transfers, so only the upper bit is looked at.
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [ 1:0] HTRANS,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic        HWRITE,
    input logic        HREADY,
    input logic        HREADYOUT,
    input logic        HRESP,
    input logic [31:0] HRDATA,

    // zero-wait accesses
    input logic [HADDR_W-1:0] look_addr,
    input logic               look_fast,
    input logic               fast_we,
    input logic [HADDR_W-1:0] fast_addr,
    input logic [       31:0] fast_wdata,

    // register bus, one entry for each target
    input logic [UNITS-1:0]              unit_req,
    input logic [UNITS-1:0]              unit_we,
    input logic [UNITS-1:0][HADDR_W-1:0] unit_addr,
    input logic [UNITS-1:0][       31:0] unit_wdata,
    input logic [UNITS-1:0]              unit_done,

    // control and status
    input logic                             ctrl_run,
    input logic                             run,
    input logic                             capture_ready,
    input logic [NUM_BANDS-1:0][       1:0] fmt,
    input logic [NUM_BANDS-1:0][       1:0] fmt_port,
    input logic [ THRESH_W-1:0]             threshold,
    input logic [ THRESH_W-1:0]             threshold_port,
    input logic [NUM_BANDS-1:0][FREQ_W-1:0] if_word,
    input logic [NUM_BANDS-1:0][FREQ_W-1:0] if_word_port,
    input logic                             worst_lag_write,
    input logic                             worst_lag_clr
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
  // Reset
  // ---------------------------------------------------------------------------
  a_reset_idle :
  assert property (!rst_n |=> HREADYOUT && !HRESP && (HRDATA == '0))
  else $error("slave not idle after a reset cycle");

  a_reset_no_access :
  assert property (!rst_n |=> (unit_req == '0) && !fast_we)
  else $error("internal access started in reset");

  // ---------------------------------------------------------------------------
  // Responses
  // ---------------------------------------------------------------------------
  a_error_two_cycles :
  assert property (disable iff (!rst_n) HRESP && !HREADYOUT |=> HRESP && HREADYOUT)
  else $error("ERROR response without its second cycle");

  a_error_first_cycle :
  assert property (disable iff (!rst_n) HRESP && HREADYOUT |-> $past(HRESP && !HREADYOUT))
  else $error("ERROR response without its first cycle");

  a_wait_holds_bus :
  assert property (disable iff (!rst_n) !HREADYOUT |-> !HREADY)
  else $error("HREADY high during a wait state of this slave");

  // ---------------------------------------------------------------------------
  // Register bus
  // ---------------------------------------------------------------------------
  a_one_target :
  assert property (disable iff (!rst_n) $onehot0(unit_req))
  else $error("request sent to two targets");

  for (genvar unit = 0; unit < UNITS; unit++) begin : g_unit
    a_hold :
    assert property (disable iff (!rst_n) unit_req[unit] && !unit_done[unit] |=> unit_req[unit]
        && $stable(
        unit_we[unit]
    ) && $stable(
        unit_addr[unit]
    ) && $stable(
        unit_wdata[unit]
    ))
    else $error("register request %0d changed before its answer", unit);

    // The targets leave reset one edge after this slave, so a target may
    // answer the request that a one-cycle reset removed.
    a_done_with_req :
    assert property (disable iff (!rst_n) unit_done[unit] |-> unit_req[unit] || (!$past(
        rst_n
    ) && $past(
        unit_req[unit]
    )))
    else $error("target %0d answered without a request", unit);

    // The target answers from its own registers, so never in the first cycle.
    a_answer_registered :
    assert property (disable iff (!rst_n) $rose(unit_req[unit]) |-> !unit_done[unit])
    else $error("target %0d answered in the cycle of its request", unit);

    // The data phase ends, or its ERROR begins, in the cycle after the answer,
    // and no target sees a request in that cycle.
    a_answer_taken :
    assert property (disable iff (!rst_n) unit_req[unit] && unit_done[unit] |=> (unit_req == '0)
        && (HREADYOUT || HRESP))
    else $error("answer of target %0d not taken in the next cycle", unit);
  end

  a_no_wait_without_req :
  assert property (disable iff (!rst_n) !HREADYOUT && !HRESP && $past(
      !HREADYOUT && !HRESP
  ) |-> (unit_req != '0))
  else $error("wait state without a register request");

  // ---------------------------------------------------------------------------
  // Ports driven by copies of registers
  // ---------------------------------------------------------------------------
  a_port_copies :
  assert property (disable iff (!rst_n) (fmt_port == fmt) && (threshold_port == threshold)
      && (if_word_port == if_word))
  else $error("a port register differs from the register it copies");

  a_worst_lag_clr :
  assert property (disable iff (!rst_n) worst_lag_clr == worst_lag_write)
  else $error("WORST_LAG clear not in the data phase of its write");

  // ---------------------------------------------------------------------------
  // Capture start and register read-back
  // ---------------------------------------------------------------------------
  a_run_after_handshake :
  assert property (disable iff (!rst_n) $rose(run) |-> $past(capture_ready))
  else $error("RUN set while the FIFO handshake was running");

  a_capture_enable_waits_ready :
  assert property (disable iff (!rst_n) run == (ctrl_run && $past(capture_ready)))
  else $error("capture enable differs from RUN gated by the last CAPTURE_READY");

  logic        read_taken;
  logic [31:0] fast_wdata_q;

  assign read_taken = HSEL && HREADY && HREADYOUT && HTRANS[1] && !HWRITE && look_fast;

  always_ff @(posedge clk) fast_wdata_q <= fast_wdata;

  for (genvar band = 0; band < NUM_BANDS; band++) begin : g_if_read
    localparam logic [HADDR_W-1:0] IF_ADDR = HADDR_W'((band == 0) ? REG_IF_L1 : REG_IF_L5);

    a_if_read_after_write :
    assert property (disable iff (!rst_n)
        fast_we && (fast_addr == IF_ADDR) && read_taken && (look_addr == IF_ADDR)
        |=> (HRDATA == fast_wdata_q) && (if_word_port[band] == fast_wdata_q))
    else $error("IF word read in a write's data phase did not return the written word");
  end

endmodule
