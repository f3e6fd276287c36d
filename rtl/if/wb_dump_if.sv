// =============================================================================
// wb_dump_if.sv : dump records from the engine to dump and results
// =============================================================================
interface wb_dump_if #(
    parameter int NUM_ARMS = 6
);
  import wb_pkg::*;

  localparam int TRACK_ARMS = (NUM_ARMS > 3) ? NUM_ARMS - 1 : NUM_ARMS;
  localparam int TRACK_VAL_W = TRACK_ARMS * 2 * ACC_W;
  localparam int DATA_VAL_W = 2 * ACC_W;

  // ch_valid qualifies both streams, which can be valid together for one ch
  logic                        ch_valid;
  logic      [       CH_W-1:0] ch;

  // tracking stream: value v = 2 arm + q (q = 0 for I) at track_vals[24 v +: 24]
  logic                        track_valid;
  dump_hdr_t                   track_hdr;
  logic      [TRACK_VAL_W-1:0] track_vals;

  // data stream, large build only: DP I and Q at data_vals[24 q +: 24]
  logic                        data_valid;
  dump_hdr_t                   data_hdr;
  logic      [ DATA_VAL_W-1:0] data_vals;

  modport engine(
      output ch_valid,
      output ch,
      output track_valid,
      output track_hdr,
      output track_vals,
      output data_valid,
      output data_hdr,
      output data_vals
  );
  modport dump(
      input ch_valid,
      input ch,
      input track_valid,
      input track_hdr,
      input track_vals,
      input data_valid,
      input data_hdr,
      input data_vals
  );
endinterface
