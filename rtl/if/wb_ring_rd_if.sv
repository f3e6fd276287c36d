// =============================================================================
// wb_ring_rd_if.sv : sample ring read port and head indices
// =============================================================================
interface wb_ring_rd_if #(
    parameter int NUM_BANDS = 2
);
  import wb_pkg::*;

  // read data follows rd_en by one cycle
  logic                                       rd_en;
  band_e                                      rd_band;
  logic    [  RING_ADDR_W-1:0]                rd_addr;
  sample_t [BLOCK_SAMPLES-1:0]                rd_data;

  // index of the next block to enter each band's ring, read by the engine's
  // checker only
  /* verilator lint_off UNUSEDSIGNAL */
  logic    [    NUM_BANDS-1:0][BLK_IDX_W-1:0] head;
  /* verilator lint_on UNUSEDSIGNAL */

  modport ingest(input rd_en, input rd_band, input rd_addr, output rd_data, output head);
  modport engine(output rd_en, output rd_band, output rd_addr, input rd_data, input head);
  modport monitor(input rd_en, input rd_band, input rd_addr, input rd_data, input head);
endinterface
