// =============================================================================
// wb_setup_if.sv : engine setup slot to the block-issue units
// =============================================================================
interface wb_setup_if #(
    parameter int NUM_ARMS = 6
);
  import wb_pkg::*;

  localparam int ACC_ROW_W = NUM_ARMS * 2 * ACC_W;
  localparam int CODE_MULT_W = FRAC_W + 2;
  localparam int TAG_W = 2;

  // slot contents, valid from the cycle after fresh until load
  logic                                       fresh;
  cfg_row_t                                   cfg;
  // Whole rows are passed and each unit takes its own fields, so some bits of
  // these rows have no reader in the engine.
  // verilator lint_off UNUSEDSIGNAL
  rate_row_t                                  rate;
  dyn_row_t                                   dyn;
  // verilator lint_on UNUSEDSIGNAL
  // accumulators, valid with acc_wr in the cycle the slot is filled
  logic                                       acc_wr;
  logic      [ACC_ROW_W-1:0]                  acc;
  sec_row_t                                   sec;

  // Rate multiples k w and k r. The carrier keeps only those that are not
  // shifts of w, so 1, 2 and 4 w have no reader.
  // verilator lint_off UNUSEDSIGNAL
  logic      [          7:1][    PHASE_W-1:0] carr_mult;
  // verilator lint_on UNUSEDSIGNAL
  logic      [          8:1][CODE_MULT_W-1:0] code_mult;

  // handoff into the issue stage
  logic                                       load;
  logic      [    TAG_W-1:0]                  tag;

  // code buffers of the slot loaded
  logic                                       code_ready;

  modport setup(
      output fresh,
      output cfg,
      output rate,
      output dyn,
      output acc_wr,
      output acc,
      output sec,
      output carr_mult,
      output code_mult,
      output load,
      output tag,
      input code_ready
  );

  modport unit(
      input fresh,
      input cfg,
      input rate,
      input dyn,
      input acc_wr,
      input acc,
      input sec,
      input carr_mult,
      input code_mult,
      input load,
      input tag
  );

  modport codegen(
      input fresh,
      input cfg,
      input rate,
      input dyn,
      input acc_wr,
      input acc,
      input sec,
      input carr_mult,
      input code_mult,
      input load,
      input tag,
      output code_ready
  );
endinterface
