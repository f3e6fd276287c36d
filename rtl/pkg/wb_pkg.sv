// =============================================================================
// wb_pkg.sv : shared widths, fields, row layouts and states
// =============================================================================
// Not every build uses every constant, so unused ones are expected here.
// verilator lint_off UNUSEDPARAM
package wb_pkg;

  // ---------------------------------------------------------------------------
  // Limits common to every build
  // ---------------------------------------------------------------------------
  localparam int MAX_CHANNELS = 64;
  localparam int CH_W = 6;
  localparam int MAX_ARMS = 6;
  localparam int MAX_BANDS = 2;
  localparam int BAND_W = 1;

  // ---------------------------------------------------------------------------
  // Samples, blocks and the ring
  // ---------------------------------------------------------------------------
  localparam int SAMPLE_W = 2;
  localparam int BLOCK_SAMPLES = 8;
  localparam int BLOCK_W = SAMPLE_W * BLOCK_SAMPLES;
  localparam int RING_BLOCKS = 512;
  localparam int RING_ADDR_W = 9;
  localparam int BLK_IDX_W = 32;
  localparam int SAMPLE_OFS_W = 3;

  // scheduler block position, modulo 2^POS_W
  localparam int POS_W = 13;
  localparam int RING_MARGIN = 16;
  localparam int OVERRUN_LAG = RING_BLOCKS - RING_MARGIN;
  localparam int FUTURE_LIMIT = 2048;

  // visits
  localparam int VISIT_MAX = 64;
  localparam int VISIT_CNT_W = 7;
  localparam int THRESH_W = 7;
  localparam int THRESH_RESET = 32;

  // ---------------------------------------------------------------------------
  // Signal path
  // ---------------------------------------------------------------------------
  localparam int PHASE_W = 32;
  localparam int FREQ_W = 32;
  localparam int CYCLE_W = 32;
  localparam int FRAC_W = 32;
  localparam int CHIP_W = 14;
  localparam int LFSR_W = 14;
  localparam int SPACING_W = 5;
  localparam int INTEG_W = 8;
  localparam int PRIM_CNT_W = 16;
  localparam int SEC_MAX = 128;
  localparam int SEC_IDX_W = 7;
  localparam int SEC_LEN_W = 8;
  localparam int SEQ_W = 16;
  localparam int DLINE_LEN = 32;
  localparam int PSUM_W = 7;
  localparam int ACC_W = 24;
  localparam int MIX_W = 3;
  localparam int PROD_W = 4;

  // largest code rate word, a quarter of the sample rate
  localparam logic [FRAC_W-1:0] CODE_RATE_MAX = 32'h4000_0000;
  localparam int CODE_LEN_MIN = 64;
  localparam int CODE_LEN_MAX = 16383;

  // ---------------------------------------------------------------------------
  // Code RAM
  // ---------------------------------------------------------------------------
  localparam int CODE_WORD_W = 32;
  // slot pitch; a slot holds the 4,092 chips of an E1 code and four spare
  localparam int SLOT_CHIPS = 4096;
  localparam int SLOT_WORDS = 128;
  localparam int SLOT_W = 6;

  // ---------------------------------------------------------------------------
  // Enumerations
  // ---------------------------------------------------------------------------
  typedef enum logic [1:0] {
    OWN_INACTIVE = 2'd0,
    OWN_IDLE     = 2'd1,
    OWN_INFLIGHT = 2'd2,
    OWN_APPLY    = 2'd3
  } own_state_e;

  typedef enum logic [BAND_W-1:0] {
    BAND_L1 = 1'b0,
    BAND_L5 = 1'b1
  } band_e;

  typedef enum logic [1:0] {
    FMT_SIGN_MAG   = 2'd0,
    FMT_OFFSET_BIN = 2'd1,
    FMT_TWOS_COMP  = 2'd2
  } adc_fmt_e;

  typedef enum logic [0:0] {
    CODE_SRC_LFSR   = 1'b0,
    CODE_SRC_MEMORY = 1'b1
  } code_src_e;

  typedef enum logic [0:0] {
    STREAM_TRACK = 1'b0,
    STREAM_DATA  = 1'b1
  } stream_e;

  // channel status cause, valid while the channel is inactive
  typedef enum logic [3:0] {
    CAUSE_NONE      = 4'd0,
    CAUSE_OVERRUN   = 4'd1,
    CAUSE_CODE_LEN  = 4'd2,
    CAUSE_SPACING   = 4'd3,
    CAUSE_INTEG_LEN = 4'd4,
    CAUSE_CODE_SLOT = 4'd5,
    CAUSE_START_BLK = 4'd6,
    CAUSE_CODE_RATE = 4'd7,
    CAUSE_BAND      = 4'd8,
    CAUSE_SEC_LEN   = 4'd9
  } chan_cause_e;

  // arm indices, large build
  localparam int ARM_VE = 0;
  localparam int ARM_E = 1;
  localparam int ARM_P = 2;
  localparam int ARM_L = 3;
  localparam int ARM_VL = 4;
  localparam int ARM_DP = 5;

  // shadow commit field groups
  localparam int COMMIT_MASK_W = 5;
  localparam int GRP_CARR_FREQ = 0;
  localparam int GRP_CODE_RATE = 1;
  localparam int GRP_BAND = 2;
  localparam int GRP_EPOCH_ADJ = 3;
  localparam int GRP_LOOP = 4;

  // ---------------------------------------------------------------------------
  // Sample encoding after format conversion
  // ---------------------------------------------------------------------------
  // bit 1 sign (1 = negative), bit 0 magnitude (1 = 3, 0 = 1)
  typedef struct packed {
    logic neg;
    logic mag3;
  } sample_t;

  // mixer output: sign and magnitude index (0 = 1, 1 = 2, 2 = 3, 3 = 6)
  typedef struct packed {
    logic       neg;
    logic [1:0] mag;
  } mix_t;

  // ---------------------------------------------------------------------------
  // Config row, written by the host while the channel is inactive
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic [INTEG_W-1:0]   data_len;
    logic [INTEG_W-1:0]   track_len;
    logic [SPACING_W-1:0] vv_spacing;
    logic [SPACING_W-1:0] el_spacing;
    logic [SLOT_W-1:0]    data_slot;
    logic [SLOT_W-1:0]    track_slot;
    logic [LFSR_W-1:0]    lfsr_b2_init;
    logic [LFSR_W-1:0]    lfsr_b_short;
    logic [LFSR_W-1:0]    lfsr_b_init;
    logic [LFSR_W-1:0]    lfsr_b_out;
    logic [LFSR_W-1:0]    lfsr_b_taps;
    logic [LFSR_W-1:0]    lfsr_a_short;
    logic [LFSR_W-1:0]    lfsr_a_init;
    logic [LFSR_W-1:0]    lfsr_a_out;
    logic [LFSR_W-1:0]    lfsr_a_taps;
    logic                 data_en;
    logic                 sec_en;
    logic                 boc_en;
    code_src_e            code_src;
    logic [CHIP_W-1:0]    code_len;
  } cfg_row_t;

  // ---------------------------------------------------------------------------
  // Rate row: host while inactive, shadow apply, loop assist
  // ---------------------------------------------------------------------------
  typedef struct packed {
    band_e             band;
    logic [FRAC_W-1:0] code_rate;
    logic [FREQ_W-1:0] carr_freq;
  } rate_row_t;

  // ---------------------------------------------------------------------------
  // Dynamic row without the working accumulators: host while inactive,
  // engine write-back
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic [SEC_IDX_W-1:0]     meas_sec_idx;
    logic [FRAC_W-1:0]        meas_frac;
    logic [CHIP_W-1:0]        meas_chip;
    logic                     meas_code_valid;
    logic [2*CODE_WORD_W-1:0] buf_data;
    logic [2*CODE_WORD_W-1:0] buf_track;
    logic                     buf_valid;
    logic [DLINE_LEN-1:0]     dline_epoch;
    logic [DLINE_LEN-1:0]     dline_data;
    logic [DLINE_LEN-1:0]     dline_track;
    logic [LFSR_W-1:0]        cnt_b;
    logic [LFSR_W-1:0]        cnt_a;
    logic [LFSR_W-1:0]        lfsr_b2;
    logic [LFSR_W-1:0]        lfsr_b;
    logic [LFSR_W-1:0]        lfsr_a;
    logic [SEQ_W-1:0]         data_seq;
    logic [SEQ_W-1:0]         track_seq;
    logic [PRIM_CNT_W-1:0]    prim_cnt;
    logic [INTEG_W-1:0]       data_cnt;
    logic [INTEG_W-1:0]       track_cnt;
    logic [SEC_IDX_W-1:0]     sec_idx;
    logic                     epoch_next;
    logic [CHIP_W-1:0]        code_chip;
    logic [FRAC_W-1:0]        code_frac;
    logic [CYCLE_W-1:0]       carr_cycles;
    logic [PHASE_W-1:0]       carr_phase;
    logic [BLK_IDX_W-1:0]     blk_pos;
  } dyn_row_t;

  // ---------------------------------------------------------------------------
  // Loop parameters: one shadow field group, copied into the loop row
  // ---------------------------------------------------------------------------
  localparam int LOOP_COEF_W = 16;
  localparam int LOOP_SHIFT_W = 6;
  localparam int LOOP_MODE_W = 7;
  localparam int DISC_W = 16;
  localparam int LOOP_INT_W = 48;
  localparam int LOOP_ACCEL_W = 32;
  localparam int LOOP_SAT_W = 3;

  // loop mode bits
  localparam int MODE_HW = 0;
  localparam int MODE_CARR3 = 1;
  localparam int MODE_DLL2 = 2;
  localparam int MODE_PLL4Q = 3;
  localparam int MODE_FLL2Q = 4;
  localparam int MODE_DLLPOW = 5;
  localparam int MODE_AID = 6;

  // sticky saturation bits
  localparam int SAT_FREQ = 0;
  localparam int SAT_ACCEL = 1;
  localparam int SAT_CODE = 2;

  // each gain is a signed mantissa k and a right shift s
  typedef struct packed {
    logic [LOOP_MODE_W-1:0]  mode;
    logic [LOOP_SHIFT_W-1:0] aid_s;
    logic [LOOP_COEF_W-1:0]  aid_k;
    logic [LOOP_SHIFT_W-1:0] dll_s2;
    logic [LOOP_COEF_W-1:0]  dll_k2;
    logic [LOOP_SHIFT_W-1:0] dll_s1;
    logic [LOOP_COEF_W-1:0]  dll_k1;
    logic [LOOP_SHIFT_W-1:0] fll_s2;
    logic [LOOP_COEF_W-1:0]  fll_k2;
    logic [LOOP_SHIFT_W-1:0] fll_s1;
    logic [LOOP_COEF_W-1:0]  fll_k1;
    logic [LOOP_SHIFT_W-1:0] pll_s3;
    logic [LOOP_COEF_W-1:0]  pll_k3;
    logic [LOOP_SHIFT_W-1:0] pll_s2;
    logic [LOOP_COEF_W-1:0]  pll_k2;
    logic [LOOP_SHIFT_W-1:0] pll_s1;
    logic [LOOP_COEF_W-1:0]  pll_k1;
  } loop_param_t;

  // ---------------------------------------------------------------------------
  // Shadow row: host, refused while a commit is pending
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic [COMMIT_MASK_W-1:0] commit_mask;
    logic [BLK_IDX_W-1:0]     commit_target;
    loop_param_t              coef;
    logic [PRIM_CNT_W-1:0]    epoch_adj;
    band_e                    band;
    logic [FRAC_W-1:0]        code_rate;
    logic [FREQ_W-1:0]        carr_freq;
  } shadow_row_t;

  // ---------------------------------------------------------------------------
  // Loop row: loop assist, shadow apply, host while inactive
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic [FRAC_W-1:0]       out_code_rate;
    logic [FREQ_W-1:0]       out_carr_freq;
    logic [DISC_W-1:0]       out_disc_dll;
    logic [DISC_W-1:0]       out_disc_fll;
    logic [DISC_W-1:0]       out_disc_pll;
    logic                    out_side_peak;
    logic                    out_valid;
    logic [SEQ_W-1:0]        out_seq;
    logic [LOOP_SAT_W-1:0]   sat;
    logic                    prev_valid;
    logic [ACC_W-1:0]        prev_qp;
    logic [ACC_W-1:0]        prev_ip;
    logic [LOOP_INT_W-1:0]   int_code;
    logic [LOOP_ACCEL_W-1:0] int_accel;
    logic [LOOP_INT_W-1:0]   int_freq;
    loop_param_t             coef;
  } loop_row_t;

  // ---------------------------------------------------------------------------
  // Secondary row, host while inactive
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic [SEC_LEN_W-1:0] sec_len;
    logic [SEC_MAX-1:0]   sec_chips;
  } sec_row_t;

  // ---------------------------------------------------------------------------
  // Row widths
  // ---------------------------------------------------------------------------
  localparam int CFG_ROW_W = $bits(cfg_row_t);
  localparam int RATE_ROW_W = $bits(rate_row_t);
  localparam int DYN_ROW_W = $bits(dyn_row_t);
  localparam int SHADOW_ROW_W = $bits(shadow_row_t);
  localparam int LOOP_ROW_W = $bits(loop_row_t);
  localparam int SEC_ROW_W = $bits(sec_row_t);

  // working accumulators follow the dynamic fields in the same bank row
  function automatic int acc_row_w(int num_arms);
    return num_arms * 2 * ACC_W;
  endfunction

  // ---------------------------------------------------------------------------
  // Stored dynamic row
  // ---------------------------------------------------------------------------
  // A build without the data arm drops the data delay line and the data code
  // buffer from the bank row and returns them as zero. The other fields keep
  // their order, so the stored row is dyn_row_t with two slices cut out.
  localparam int DYN_DATA_W = DLINE_LEN + 2 * CODE_WORD_W;

  function automatic int dyn_field_lsb(bit code_buffer);
    dyn_row_t                 mark;
    logic     [DYN_ROW_W-1:0] bits;
    mark = '0;
    if (code_buffer) mark.buf_data = '1;
    else mark.dline_data = '1;
    bits = mark;
    for (int i = 0; i < DYN_ROW_W; i++) if (bits[i]) return i;
    return 0;
  endfunction

  localparam int DLINE_DATA_LSB = dyn_field_lsb(1'b0);
  localparam int BUF_DATA_LSB = dyn_field_lsb(1'b1);
  localparam int BUF_DATA_MSB = BUF_DATA_LSB + 2 * CODE_WORD_W - 1;
  localparam int DLINE_DATA_MSB = DLINE_DATA_LSB + DLINE_LEN - 1;
  localparam int DYN_MID_W = BUF_DATA_LSB - DLINE_DATA_MSB - 1;
  localparam int DYN_TOP_W = DYN_ROW_W - BUF_DATA_MSB - 1;

  function automatic bit has_data_arm(int num_arms);
    return num_arms == MAX_ARMS;
  endfunction

  function automatic int dyn_store_w(int num_arms);
    return has_data_arm(num_arms) ? DYN_ROW_W : DYN_ROW_W - DYN_DATA_W;
  endfunction

  // stored bits in the low end, the rest zero
  function automatic logic [DYN_ROW_W-1:0] dyn_pack(dyn_row_t row, int num_arms);
    logic [DYN_ROW_W-1:0] bits;
    bits = row;
    if (has_data_arm(num_arms)) return bits;
    return DYN_ROW_W'({
      bits[DYN_ROW_W-1:BUF_DATA_MSB+1],
      bits[BUF_DATA_LSB-1:DLINE_DATA_MSB+1],
      bits[DLINE_DATA_LSB-1:0]
    });
  endfunction

  function automatic dyn_row_t dyn_unpack(logic [DYN_ROW_W-1:0] stored, int num_arms);
    if (has_data_arm(num_arms)) return dyn_row_t'(stored);
    return dyn_row_t'({
      stored[DLINE_DATA_LSB+DYN_MID_W+:DYN_TOP_W],
      {(2 * CODE_WORD_W) {1'b0}},
      stored[DLINE_DATA_LSB+:DYN_MID_W],
      {DLINE_LEN{1'b0}},
      stored[DLINE_DATA_LSB-1:0]
    });
  endfunction

  // ---------------------------------------------------------------------------
  // State banks
  // ---------------------------------------------------------------------------
  typedef enum logic [2:0] {
    BANK_CFG    = 3'd0,
    BANK_RATE   = 3'd1,
    BANK_DYN    = 3'd2,
    BANK_SHADOW = 3'd3,
    BANK_LOOP   = 3'd4,
    BANK_SEC    = 3'd5
  } bank_e;

  localparam int NUM_BANKS = 6;

  // ---------------------------------------------------------------------------
  // Dump records
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic [SAMPLE_OFS_W-1:0] offset;
    logic [BLK_IDX_W-1:0]    blk;
    logic [SEQ_W-1:0]        seq;
  } dump_hdr_t;

  // ---------------------------------------------------------------------------
  // Measurement
  // ---------------------------------------------------------------------------
  localparam int MEAS_MARGIN = 8;
  localparam int MEAS_PROMPT_MAX = 32;

  typedef enum logic [1:0] {
    MISS_NONE     = 2'd0,
    MISS_DISABLE  = 2'd1,
    MISS_OVERRUN  = 2'd2,
    MISS_START    = 2'd3
  } meas_miss_e;

  // ---------------------------------------------------------------------------
  // Acquisition
  // ---------------------------------------------------------------------------
  localparam int ACQ_CORRELATORS = 16;
  localparam int SNAP_BLOCKS = 5625;
  localparam int ACQ_CODE_CHIPS = 10240;
  localparam int ACQ_COH_MIN = 32;
  localparam int ACQ_STEP_MAX = 64;
  localparam int ACQ_PERIOD_MAX = 65535;
  localparam int ACQ_BINS_MAX = 255;

  typedef enum logic [2:0] {
    ACQ_IDLE      = 3'd0,
    ACQ_CAPTURING = 3'd1,
    ACQ_SEARCHING = 3'd2,
    ACQ_DONE      = 3'd3,
    ACQ_ERROR     = 3'd4
  } acq_state_e;

  typedef enum logic [3:0] {
    ACQ_CAUSE_NONE     = 4'd0,
    ACQ_CAUSE_GAP      = 4'd1,
    ACQ_CAUSE_OVERFLOW = 4'd2
  } acq_cause_e;

  // ---------------------------------------------------------------------------
  // Register map, byte addresses within the slave
  // ---------------------------------------------------------------------------
  localparam int HADDR_W = 18;

  localparam logic [HADDR_W-1:0] GLOBAL_BASE = 18'h0_0000;
  localparam logic [HADDR_W-1:0] CHAN_BASE = 18'h1_0000;
  localparam int CHAN_PAGE_W = 10;
  localparam logic [HADDR_W-1:0] CODE_BASE = 18'h2_0000;
  localparam logic [HADDR_W-1:0] MEAS_BASE = 18'h3_0000;
  localparam logic [HADDR_W-1:0] ACQ_BASE = 18'h3_4000;

endpackage
// verilator lint_on UNUSEDPARAM
