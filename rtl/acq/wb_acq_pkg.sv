// =============================================================================
// wb_acq_pkg.sv : acquisition widths and limits
// =============================================================================
// verilator lint_off UNUSEDPARAM
package wb_acq_pkg;
  import wb_pkg::*;

  // ---------------------------------------------------------------------------
  // Configuration fields
  // ---------------------------------------------------------------------------
  localparam int HYP_W = 16;
  localparam int STEP_W = 7;
  localparam int BIN_W = 8;
  localparam int COH_LEN_W = 13;
  localparam int NONCOH_W = 8;
  localparam int PERIOD_W = 16;
  localparam int WIN_CODE_W = 16;
  localparam int WIN_BINS_W = 8;
  localparam int CODE_WORDS = 6;

  // ---------------------------------------------------------------------------
  // Snapshot and replay
  // ---------------------------------------------------------------------------
  // two blocks per snapshot word
  localparam int SNAP_WORDS = (SNAP_BLOCKS + 1) / 2;
  localparam int SNAP_ADDR_W = $clog2(SNAP_WORDS);
  localparam int SNAP_BLK_W = $clog2(SNAP_BLOCKS + 1);
  localparam int WARM_W = 7;
  localparam int STREAMS = 2;
  localparam int FREQ_MULTS = 4;
  localparam int RATE_MULT_W = FRAC_W + 2;

  // ---------------------------------------------------------------------------
  // Code buffer: chips 0 to L - 1 and the first 32 chips again, in two banks
  // of 32-chip words
  // ---------------------------------------------------------------------------
  localparam int BUF_WORDS = ACQ_CODE_CHIPS / CODE_WORD_W + 1;
  localparam int BANK_DEPTH = (BUF_WORDS + 1) / 2;
  localparam int BANK_ADDR_W = $clog2(BANK_DEPTH);
  localparam int BUF_WORD_W = $clog2(BUF_WORDS);
  localparam int CHIP_OFS_W = 5;

  // ---------------------------------------------------------------------------
  // Correlation and power
  // ---------------------------------------------------------------------------
  localparam int HYP_LOCAL_W = 4;
  localparam int GROUP_W = HYP_W - HYP_LOCAL_W;
  localparam int TREE_W = 7;
  localparam int COH_W = 20;
  localparam int MAG_W = COH_W - 1;
  localparam int POW_W = 38;
  localparam int SUM_W = 64;
  localparam int SQ_SEQ_W = 5;
  localparam int DELAY_POS_W = PERIOD_W + 2;
  localparam int QUOT_BITS = 8;
  localparam int CYCLES_W = 32;

  // ---------------------------------------------------------------------------
  // Code phase as chip index and fraction, modulo L 2^32
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic [CHIP_W-1:0] chip;
    logic [FRAC_W-1:0] frac;
  } code_phase_t;

  // ---------------------------------------------------------------------------
  // Position of a block within the search
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic stream;
    logic seg_first;
    logic seg_last;
    logic noncoh_first;
    logic noncoh_last;
  } blk_flags_t;

  typedef struct packed {
    logic [BIN_W-1:0]   bin;
    logic [GROUP_W-1:0] group;
    logic               final_pass;
  } pass_ctx_t;

endpackage
// verilator lint_on UNUSEDPARAM
