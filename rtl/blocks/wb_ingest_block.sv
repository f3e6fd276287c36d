// =============================================================================
// wb_ingest_block.sv : sample ingest with flat ports for layout
// =============================================================================
module wb_ingest_block
  import wb_pkg::*;
#(
    parameter int NUM_CHANNELS = wb_cfg_pkg::NUM_CHANNELS,
    parameter int NUM_BANDS    = wb_cfg_pkg::NUM_BANDS
) (
    input  logic                                            clk,
    input  logic                                            rst_n,
    input  logic                                            adc_clk,
    input  logic                                            adc_rst_n,
    input  logic     [     SAMPLE_W-1:0]                    adc_l1,
    input  logic     [     SAMPLE_W-1:0]                    adc_l5,
    // status
    input  logic                                            csr_run,
    output logic                                            csr_capture_ready,
    input  adc_fmt_e [    NUM_BANDS-1:0]                    csr_fmt,
    output logic     [    NUM_BANDS-1:0]                    csr_ev_overflow,
    output logic     [    NUM_BANDS-1:0]                    csr_ev_gap,
    output logic     [    NUM_BANDS-1:0][    BLK_IDX_W-1:0] csr_head,
    // sample ring
    input  logic                                            ring_rd_en,
    input  band_e                                           ring_rd_band,
    input  logic     [  RING_ADDR_W-1:0]                    ring_rd_addr,
    output sample_t  [BLOCK_SAMPLES-1:0]                    ring_rd_data,
    output logic     [    NUM_BANDS-1:0][    BLK_IDX_W-1:0] ring_head,
    // snapshot stream
    output logic                                            snap_valid,
    output logic     [    BLK_IDX_W-1:0]                    snap_blk,
    output sample_t  [    NUM_BANDS-1:0][BLOCK_SAMPLES-1:0] snap_data
);

  // ===========================================================================
  // Boundaries
  // ===========================================================================
  wb_csr_if #(
      .NUM_CHANNELS(NUM_CHANNELS),
      .NUM_BANDS   (NUM_BANDS)
  ) csr ();

  wb_ring_rd_if #(.NUM_BANDS(NUM_BANDS)) ring ();

  wb_snap_if #(.NUM_BANDS(NUM_BANDS)) snap ();

  // ===========================================================================
  // Status
  // ===========================================================================
  assign csr.run           = csr_run;
  assign csr.fmt           = csr_fmt;
  assign csr_capture_ready = csr.capture_ready;
  assign csr_ev_overflow   = csr.ev_overflow;
  assign csr_ev_gap        = csr.ev_gap;
  assign csr_head          = csr.head;

  // ===========================================================================
  // Sample ring
  // ===========================================================================
  assign ring.rd_en        = ring_rd_en;
  assign ring.rd_band      = ring_rd_band;
  assign ring.rd_addr      = ring_rd_addr;
  assign ring_rd_data      = ring.rd_data;
  assign ring_head         = ring.head;

  // ===========================================================================
  // Snapshot stream
  // ===========================================================================
  assign snap_valid        = snap.valid;
  assign snap_blk          = snap.blk;
  assign snap_data         = snap.data;

  // ===========================================================================
  // Ingest
  // ===========================================================================
  wb_ingest #(
      .NUM_BANDS(NUM_BANDS)
  ) u_ingest (
      .clk      (clk),
      .rst_n    (rst_n),
      .adc_clk  (adc_clk),
      .adc_rst_n(adc_rst_n),
      .adc_l1   (adc_l1),
      .adc_l5   (adc_l5),
      .csr      (csr.ingest),
      .ring     (ring.ingest),
      .snap     (snap.ingest)
  );

endmodule
