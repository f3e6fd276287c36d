// =============================================================================
// wb_csr_if.sv : global control and status between host and units
// =============================================================================
interface wb_csr_if #(
    parameter int NUM_CHANNELS = 64,
    parameter int NUM_BANDS    = 2
);
  import wb_pkg::*;

  // ingest
  logic                                       run;
  adc_fmt_e [   NUM_BANDS-1:0]                fmt;
  logic     [   NUM_BANDS-1:0]                ev_overflow;
  logic     [   NUM_BANDS-1:0]                ev_gap;
  logic     [   NUM_BANDS-1:0][BLK_IDX_W-1:0] head;

  // scheduler
  logic     [    THRESH_W-1:0]                threshold;
  logic                                       worst_lag_clr;
  logic     [       POS_W-1:0]                worst_lag;
  logic                                       ev_overrun;
  logic     [NUM_CHANNELS-1:0]                active;

  // dump and results
  logic                                       ev_result;

  modport host(
      output run,
      output fmt,
      input ev_overflow,
      input ev_gap,
      input head,
      output threshold,
      output worst_lag_clr,
      input worst_lag,
      input ev_overrun,
      input active,
      input ev_result
  );
  modport ingest(input run, input fmt, output ev_overflow, output ev_gap, output head);
  modport sched(
      input head,
      input threshold,
      input worst_lag_clr,
      output worst_lag,
      output ev_overrun,
      output active
  );
  modport dump(output ev_result);
endinterface
