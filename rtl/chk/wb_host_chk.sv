// =============================================================================
// wb_host_chk.sv : AHB-Lite and register bus assertions
// =============================================================================
module wb_host_chk
  import wb_pkg::*;
  import wb_regs_pkg::*;
#(
    parameter int NUM_BANDS = 2
) (
    input logic clk,
    input logic rst_n,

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

    // front end
    input logic [HADDR_W-1:0] look_addr,
    input logic               look_fast,
    input logic               fast_we,
    input logic [HADDR_W-1:0] fast_addr,
    input logic [       31:0] fast_wdata,
    input logic               bus_req,
    input logic               bus_we,
    input logic [HADDR_W-1:0] bus_addr,
    input logic [       31:0] bus_wdata,
    input logic               bus_done,

    // internal slaves
    input logic chan_req,
    input logic chan_done,
    input logic results_req,
    input logic results_done,
    input logic code_req,
    input logic code_done,

    // control and status
    input logic                             ctrl_run,
    input logic                             run,
    input logic                             capture_ready,
    input logic [NUM_BANDS-1:0][FREQ_W-1:0] if_word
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
  assert property (!rst_n |=> !bus_req && !fast_we)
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
  a_bus_hold :
  assert property (disable iff (!rst_n) bus_req && !bus_done |=> bus_req && $stable(
      bus_we
  ) && $stable(
      bus_addr
  ) && $stable(
      bus_wdata
  ))
  else $error("register request changed before done");

  a_bus_done_with_req :
  assert property (disable iff (!rst_n) bus_done |-> bus_req)
  else $error("done without a request");

  a_bus_release :
  assert property (disable iff (!rst_n) bus_done |=> !bus_req)
  else $error("request held after done");

  a_one_slave :
  assert property (disable iff (!rst_n) $onehot0({chan_req, results_req, code_req}))
  else $error("request routed to two slaves");

  a_chan_done :
  assert property (disable iff (!rst_n) chan_done |-> chan_req)
  else $error("channel slave done without a request");

  a_results_done :
  assert property (disable iff (!rst_n) results_done |-> results_req)
  else $error("results slave done without a request");

  a_code_done :
  assert property (disable iff (!rst_n) code_done |-> code_req)
  else $error("code RAM slave done without a request");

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
        |=> (HRDATA == fast_wdata_q) && (if_word[band] == fast_wdata_q))
    else $error("IF word read in a write's data phase did not return the written word");
  end

endmodule
