// =============================================================================
// wb_loop_req_if.sv : loop requests between scheduler and loop assist
// =============================================================================
interface wb_loop_req_if #(
    parameter int NUM_CHANNELS = 64
);
  import wb_pkg::*;

  // posted when a tracking dump visit's write-back has landed
  logic                    req_valid;
  logic [        CH_W-1:0] req_ch;
  logic                    req_carr_applied;
  logic                    req_code_applied;

  // the channel's loop work is over: rows landed, skipped or dropped
  logic                    done_valid;
  logic [        CH_W-1:0] done_ch;

  // a queued request of a stopping channel is dropped without a write
  logic [NUM_CHANNELS-1:0] stopping;

  modport sched(
      output req_valid,
      output req_ch,
      output req_carr_applied,
      output req_code_applied,
      output stopping,
      input done_valid,
      input done_ch
  );
  modport loop(
      input req_valid,
      input req_ch,
      input req_carr_applied,
      input req_code_applied,
      input stopping,
      output done_valid,
      output done_ch
  );
  modport monitor(
      input req_valid,
      input req_ch,
      input req_carr_applied,
      input req_code_applied,
      input stopping,
      input done_valid,
      input done_ch
  );
endinterface
