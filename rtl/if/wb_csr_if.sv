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
  logic                                       capture_ready;
  adc_fmt_e [   NUM_BANDS-1:0]                fmt;
  logic     [   NUM_BANDS-1:0]                ev_overflow;
  logic     [   NUM_BANDS-1:0]                ev_gap;
  logic     [   NUM_BANDS-1:0][BLK_IDX_W-1:0] head;

  // scheduler
  logic     [    THRESH_W-1:0]                threshold;
  logic                                       worst_lag_clr;
  logic     [       POS_W-1:0]                worst_lag;
  logic     [       POS_W-1:0]                worst_lag_sample;
  logic                                       ev_overrun;
  logic     [NUM_CHANNELS-1:0]                active;

  // dump and results
  logic                                       ev_result;

  // loop assist: intermediate frequency word of each band
  logic     [   NUM_BANDS-1:0][   FREQ_W-1:0] if_word;

  // measurement and acquisition
  logic                                       ev_meas;
  logic                                       ev_acq;
  logic                                       ev_acq_error;

  modport host(
      output run,
      input capture_ready,
      output fmt,
      input ev_overflow,
      input ev_gap,
      input head,
      output threshold,
      output worst_lag_clr,
      input worst_lag,
      input worst_lag_sample,
      input ev_overrun,
      input active,
      input ev_result,
      output if_word,
      input ev_meas,
      input ev_acq,
      input ev_acq_error
  );
  modport ingest(
      input run,
      output capture_ready,
      input fmt,
      output ev_overflow,
      output ev_gap,
      output head
  );
  modport sched(
      input head,
      input threshold,
      input worst_lag_clr,
      output worst_lag,
      output worst_lag_sample,
      output ev_overrun,
      output active
  );
  modport dump(output ev_result);
  modport loop(input if_word);
  modport meas(input head, output ev_meas);
  modport acq(input head, input ev_overflow, input ev_gap, output ev_acq, output ev_acq_error);
endinterface
