// =============================================================================
// wb_code_ram_chk.sv : code RAM port assertions, attached with bind
// =============================================================================
module wb_code_ram_chk (
    input logic clk,
    input logic rst_n,

    // engine and acquisition ports, and the cycles they take
    input logic engine_req,
    input logic engine_port_gnt,
    input logic engine_gnt,
    input logic engine_rvalid,
    input logic acq_req,
    input logic acq_port_gnt,
    input logic acq_gnt,
    input logic acq_rvalid,
    input logic acq_forced,

    // host port and its grant
    input logic host_req,
    input logic host_done,
    input logic host_err,
    input logic host_pending,
    input logic host_gnt,
    input logic host_forced
);

  // done follows the first cycle of req by at most this many cycles
  localparam int HOST_BOUND = 3;
  localparam int WAIT_W = 3;

  // refusals of a fill read in a row: the forced wait and one host access
  localparam int FILL_REFUSALS_MAX = 19;
  // cycles between two engine refusals of one kind; the host spacing is the
  // pace of the AHB slave, which takes its next transfer after the done cycle
  localparam int FILL_SPACING_MIN = 17;
  localparam int HOST_SPACING_MIN = 5;
  localparam int GAP_W = 5;

  // Checked reset
  logic live;

  wb_chk_reset u_reset (
      .clk       (clk),
      .unit_rst_n(rst_n),
      .rst_n     (live)
  );

  // ===========================================================================
  // Grants
  // ===========================================================================
  a_no_grant_in_reset :
  assert property (@(posedge clk) !rst_n |-> !engine_gnt && !acq_gnt && !host_gnt);

  a_one_grant :
  assert property (@(posedge clk) disable iff (!live) $onehot0({engine_gnt, acq_gnt, host_gnt}));

  a_engine_gnt_req :
  assert property (@(posedge clk) disable iff (!live) engine_gnt |-> engine_req);

  a_acq_gnt_req :
  assert property (@(posedge clk) disable iff (!live) acq_gnt |-> acq_req);

  a_engine_first :
  assert property (@(posedge clk) disable iff (!live)
    engine_req && !engine_gnt |-> host_forced || acq_forced);

  a_host_reserved :
  assert property (@(posedge clk) disable iff (!live) host_gnt |-> host_pending && host_forced);

  a_acq_last :
  assert property (@(posedge clk) disable iff (!live) acq_gnt |-> acq_forced && !host_forced);

  // ===========================================================================
  // Port grants
  // ===========================================================================
  // The engine takes the cycle when its grant meets its request, and the fill
  // sees its grant one cycle after the cycle it took.
  a_engine_port_gnt :
  assert property (@(posedge clk) disable iff (!live)
    engine_gnt == (engine_req && engine_port_gnt));

  a_acq_port_gnt :
  assert property (@(posedge clk) disable iff (!live) acq_port_gnt == $past(acq_gnt));

  // ===========================================================================
  // Forced slots: bounded fill wait, spacing of engine refusals
  // ===========================================================================
  logic [GAP_W-1:0] acq_refused;
  logic [GAP_W-1:0] fill_gap;
  logic [GAP_W-1:0] host_gap;
  logic             fill_took;
  logic             host_took;

  assign fill_took = engine_req && acq_gnt;
  assign host_took = engine_req && host_gnt;

  always_ff @(posedge clk) begin
    if (!live) begin
      acq_refused <= '0;
      fill_gap    <= '1;
      host_gap    <= '1;
    end else begin
      acq_refused <= (acq_req && !acq_gnt) ? acq_refused + 1'b1 : '0;
      if (fill_took) begin
        fill_gap <= '0;
      end else if (fill_gap != '1) begin
        fill_gap <= fill_gap + 1'b1;
      end
      if (host_took) begin
        host_gap <= '0;
      end else if (host_gap != '1) begin
        host_gap <= host_gap + 1'b1;
      end
    end
  end

  a_fill_bound :
  assert property (@(posedge clk) disable iff (!live) acq_refused <= GAP_W'(FILL_REFUSALS_MAX));

  a_fill_spacing :
  assert property (@(posedge clk) disable iff (!live)
    fill_took |-> fill_gap >= GAP_W'(FILL_SPACING_MIN - 1));

  a_host_spacing :
  assert property (@(posedge clk) disable iff (!live)
    host_took |-> host_gap >= GAP_W'(HOST_SPACING_MIN - 1));

  // ===========================================================================
  // Read data one cycle after the grant
  // ===========================================================================
  logic engine_read_q;
  logic acq_read_q;

  always_ff @(posedge clk) begin
    if (!live) begin
      engine_read_q <= 1'b0;
      acq_read_q    <= 1'b0;
    end else begin
      engine_read_q <= engine_gnt;
      acq_read_q    <= acq_gnt;
    end
  end

  a_engine_rvalid :
  assert property (@(posedge clk) disable iff (!live) engine_rvalid == engine_read_q);

  a_acq_rvalid :
  assert property (@(posedge clk) disable iff (!live) acq_rvalid == acq_read_q);

  // ===========================================================================
  // Host completion
  // ===========================================================================
  logic [WAIT_W-1:0] host_wait;
  logic              host_open;

  // host_open marks a request that has not completed; the done cycle itself
  // still shows the request that it completes
  always_ff @(posedge clk) begin
    if (!live) begin
      host_open <= 1'b0;
      host_wait <= '0;
    end else if (host_done) begin
      host_open <= 1'b0;
      host_wait <= '0;
    end else if (host_req) begin
      host_open <= 1'b1;
      host_wait <= host_wait + 1'b1;
    end
  end

  a_done_pulse :
  assert property (@(posedge clk) disable iff (!live) host_done |=> !host_done);

  a_err_with_done :
  assert property (@(posedge clk) disable iff (!live) host_err |-> host_done);

  a_done_after_req :
  assert property (@(posedge clk) disable iff (!live) host_done |-> host_open);

  a_host_bound :
  assert property (@(posedge clk) disable iff (!live) host_wait <= WAIT_W'(HOST_BOUND));

endmodule
