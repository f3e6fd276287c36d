// =============================================================================
// wb_snap_if.sv : converted sample stream for snapshot capture
// =============================================================================
interface wb_snap_if #(
    parameter int NUM_BANDS = 2
);
  import wb_pkg::*;

  // one block of every band per valid cycle; the acquisition unit that reads
  // these is not in this release
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                       valid;
  logic    [BLK_IDX_W-1:0]                    blk;
  sample_t [NUM_BANDS-1:0][BLOCK_SAMPLES-1:0] data;
  /* verilator lint_on UNUSEDSIGNAL */

  modport ingest(output valid, output blk, output data);
  modport acq(input valid, input blk, input data);
endinterface
