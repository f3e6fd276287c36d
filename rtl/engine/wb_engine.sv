// =============================================================================
// wb_engine.sv : time-multiplexed correlator engine
// =============================================================================
module wb_engine
  import wb_pkg::*;
#(
    parameter int NUM_CHANNELS = 64,
    parameter int NUM_ARMS     = 6,
    parameter int NUM_BANDS    = 2,
    parameter int CODE_SLOTS   = 36
) (
    input logic                clk,
    input logic                rst_n,
          wb_visit_if.engine   visit,
          wb_ring_rd_if.engine ring,
          wb_coderam_if.client code,
          wb_dump_if.engine    dump,
          wb_meas_if.engine    meas
);

  // ===========================================================================
  // Build checks
  // ===========================================================================
  if ((NUM_ARMS != 3) && (NUM_ARMS != MAX_ARMS)) begin : g_bad_arms
    $error("wb_engine: NUM_ARMS must be 3 or 6");
  end
  if ((NUM_BANDS < 1) || (NUM_BANDS > MAX_BANDS)) begin : g_bad_bands
    $error("wb_engine: NUM_BANDS must be 1 or 2");
  end
  if ((NUM_CHANNELS < 1) || (NUM_CHANNELS > MAX_CHANNELS)) begin : g_bad_channels
    $error("wb_engine: NUM_CHANNELS must be 1 to 64");
  end
  if (CODE_SLOTS * SLOT_WORDS > (1 << wb_engine_pkg::CODE_ADDR_W)) begin : g_bad_slots
    $error("wb_engine: code RAM slots exceed the code address");
  end

  // ===========================================================================
  // Internal boundaries
  // ===========================================================================
  wb_setup_if #(.NUM_ARMS(NUM_ARMS)) setup_bus ();
  wb_issue_if issue_bus ();
  wb_marker_if marker_bus ();
  wb_phase_if phase_bus ();
  wb_mix_if mix_bus ();
  wb_replica_if replica_bus ();
  wb_psum_if #(.NUM_ARMS(NUM_ARMS)) psum_bus ();
  wb_final_if #(.NUM_ARMS(NUM_ARMS)) final_bus ();
  wb_latch_if latch_bus ();

  // ===========================================================================
  // Setup and issue
  // ===========================================================================
  wb_visit_setup #(
      .NUM_CHANNELS(NUM_CHANNELS),
      .NUM_ARMS    (NUM_ARMS)
  ) u_setup (
      .clk         (clk),
      .rst_n       (rst_n),
      .start_valid (visit.start_valid),
      .start_ready (visit.start_ready),
      .start_ch    (visit.start_ch),
      .start_nblk  (visit.start_nblk),
      .start_cfg   (visit.start_cfg),
      .start_rate  (visit.start_rate),
      .start_dyn   (visit.start_dyn),
      .start_acc   (visit.start_acc),
      .start_sec   (visit.start_sec),
      .stop_mask   (visit.stop_mask),
      .blk_valid   (visit.blk_valid),
      .blk_ch      (visit.blk_ch),
      .blk_idx     (visit.blk_idx),
      .ring_rd_en  (ring.rd_en),
      .ring_rd_band(ring.rd_band),
      .ring_rd_addr(ring.rd_addr),
      .setup       (setup_bus),
      .issue       (issue_bus),
      .final_state (final_bus)
  );

  // ===========================================================================
  // Code NCO and generator
  // ===========================================================================
  wb_code_nco #(
      .NUM_ARMS(NUM_ARMS)
  ) u_code_nco (
      .clk        (clk),
      .setup      (setup_bus),
      .issue      (issue_bus),
      .marker     (marker_bus),
      .latch      (latch_bus),
      .final_state(final_bus)
  );

  wb_code_gen u_code_gen (
      .clk        (clk),
      .rst_n      (rst_n),
      .setup      (setup_bus),
      .issue      (issue_bus),
      .marker     (marker_bus),
      .code       (code),
      .replica    (replica_bus),
      .latch      (latch_bus),
      .final_state(final_bus)
  );

  // ===========================================================================
  // Carrier and mixer
  // ===========================================================================
  wb_carrier_nco u_carrier_nco (
      .clk        (clk),
      .rst_n      (rst_n),
      .setup      (setup_bus),
      .issue      (issue_bus),
      .phase_out  (phase_bus),
      .latch      (latch_bus),
      .final_state(final_bus)
  );

  wb_mixer u_mixer (
      .clk     (clk),
      .rst_n   (rst_n),
      .samples (ring.rd_data),
      .phase_in(phase_bus),
      .mix     (mix_bus)
  );

  // ===========================================================================
  // Correlator and accumulators
  // ===========================================================================
  wb_correlator #(
      .NUM_ARMS(NUM_ARMS)
  ) u_correlator (
      .clk        (clk),
      .rst_n      (rst_n),
      .setup      (setup_bus),
      .replica    (replica_bus),
      .mix        (mix_bus),
      .psum       (psum_bus),
      .final_state(final_bus)
  );

  wb_accum #(
      .NUM_ARMS(NUM_ARMS)
  ) u_accum (
      .clk        (clk),
      .rst_n      (rst_n),
      .setup      (setup_bus),
      .psum       (psum_bus),
      .dump       (dump),
      .final_state(final_bus)
  );

  // ===========================================================================
  // Measurement latch
  // ===========================================================================
  wb_meas_latch #(
      .NUM_CHANNELS(NUM_CHANNELS),
      .NUM_ARMS    (NUM_ARMS)
  ) u_meas_latch (
      .clk        (clk),
      .rst_n      (rst_n),
      .setup      (setup_bus),
      .issue      (issue_bus),
      .latch      (latch_bus),
      .final_state(final_bus),
      .meas       (meas)
  );

  // ===========================================================================
  // Visit end
  // ===========================================================================
  wb_visit_end #(
      .NUM_ARMS(NUM_ARMS)
  ) u_visit_end (
      .clk           (clk),
      .rst_n         (rst_n),
      .final_state   (final_bus),
      .end_valid     (visit.end_valid),
      .end_ch        (visit.end_ch),
      .end_nblk      (visit.end_nblk),
      .end_track_dump(visit.end_track_dump),
      .end_stopped   (visit.end_stopped),
      .end_dump_blk  (visit.end_dump_blk),
      .end_dyn       (visit.end_dyn),
      .end_acc       (visit.end_acc)
  );

endmodule
