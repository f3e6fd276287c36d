// =============================================================================
// wb_tb_cover.sv : top-level functional covergroups
// =============================================================================
// Compiled by make coverage only. The ports of wb_gnss_top are sampled where
// they show an event, and the unit boundaries inside it where they do not.
`ifdef WB_COVERAGE
module wb_tb_cover
  import wb_pkg::*;
  import wb_engine_pkg::*;
#(
    parameter int NUM_ARMS  = 6,
    parameter int NUM_BANDS = 2
) (
    input logic                           clk,
    input logic                           rst_n,
    // AHB-Lite and interrupts
    input logic                           hsel,
    input logic                           hready,
    input logic       [              1:0] htrans,
    input logic                           hwrite,
    input logic       [             31:0] haddr,
    input logic       [              2:0] hsize,
    input logic       [             31:0] hrdata,
    input logic                           hreadyout,
    input logic                           hresp,
    input logic                           irq_result,
    input logic                           irq_meas,
    input logic                           irq_acq,
    input logic                           irq_error,
    // ERROR causes
    input logic                           front_take,
    input logic                           front_error,
    input logic                           bus_req,
    input logic                           bus_done,
    input logic                           bus_err,
    input logic       [      HADDR_W-1:0] bus_addr,
    input logic       [             31:0] bus_wdata,
    input logic                           chan_req,
    input logic                           chan_page_ok,
    input logic                           chan_row,
    input logic                           chan_word_ok,
    input logic                           chan_owner_ok,
    input logic                           chan_value_ok,
    input bank_e                          chan_bank,
    input own_state_e                     chan_own,
    input logic                           chan_stopping,
    input logic                           chan_commit,
    input logic                           chan_meas_pending,
    input logic                           meas_req_error,
    input logic                           acq_known,
    input logic       [             13:0] acq_ofs,
    input logic       [             31:0] acq_wdata,
    // irq_error sources
    input logic       [    NUM_BANDS-1:0] ev_overflow,
    input logic       [    NUM_BANDS-1:0] ev_gap,
    input logic                           ev_overrun,
    input logic                           ev_acq_error,
    // ingest
    input logic                           run,
    input adc_fmt_e   [    NUM_BANDS-1:0] fmt,
    // visit start
    input logic                           start_valid,
    input logic                           start_ready,
    input logic       [         CH_W-1:0] start_ch,
    input logic       [  VISIT_CNT_W-1:0] start_nblk,
    input band_e                          start_band,
    // visit read from the banks or the write-back buffer
    input logic                           read_go,
    input logic                           read_forward,
    // shadow apply
    input logic       [              1:0] land_state,
    input logic       [    BLK_IDX_W-1:0] land_behind,
    input logic       [COMMIT_MASK_W-1:0] land_commit_mask,
    input logic                           land_applied,
    input logic       [COMMIT_MASK_W-1:0] land_mask,
    // prompt epoch of the issued block
    input logic                           epoch_valid,
    input logic       [ SAMPLE_OFS_W-1:0] epoch_ofs,
    // epochs of the leading replica and the secondary code
    input logic                           setup_load,
    input logic       [    SPACING_W-1:0] setup_el,
    input logic       [    SPACING_W-1:0] setup_vv,
    input logic                           setup_meas_code,
    input logic                           issue_block,
    input logic                           issue_first,
    input logic       [      EXT_LEN-1:0] epoch_ext,
    input logic       [  BLOCK_SAMPLES:1] lead_epoch,
    input logic                           sec_step,
    input logic                           sec_wrap,
    // dumps
    input logic                           dump_valid,
    input logic       [         CH_W-1:0] dump_ch,
    input logic       [    BLK_IDX_W-1:0] track_blk,
    input logic       [        SEQ_W-1:0] track_seq,
    input logic                           track_valid,
    input logic       [ SAMPLE_OFS_W-1:0] track_ofs,
    input logic                           data_valid,
    input logic       [ SAMPLE_OFS_W-1:0] data_ofs,
    // measurement records
    input logic                           meas_rec_valid,
    input logic       [ SAMPLE_OFS_W-1:0] meas_sample,
    input logic                           meas_hit_code,
    input logic                           meas_hit_rec,
    input logic       [ SAMPLE_OFS_W-1:0] meas_set_sample,
    // loop row write-back
    input logic                           loop_req,
    input logic                           loop_we,
    input loop_row_t                      loop_wdata,
    input logic                           loop_rvalid,
    input loop_row_t                      loop_rdata,
    // acquisition
    input logic                           acq_start,
    input logic                           acq_abort,
    input logic                           acq_error,
    input logic       [              1:0] acq_bands,
    input code_src_e                      acq_code_src,
    input logic       [             12:0] acq_coh_len,
    input logic       [              7:0] acq_noncoh,
    input logic                           peak_valid,
    input logic                           peak_above_peak,
    input logic                           peak_above_second,
    input logic                           peak_in_window
);

  // ---------------------------------------------------------------------------
  // Host side
  // ---------------------------------------------------------------------------
  typedef enum logic [2:0] {
    REGION_GLOBAL,
    REGION_CHANNEL,
    REGION_CODE,
    REGION_MEAS,
    REGION_ACQ,
    REGION_NONE
  } region_e;

  region_e region_q;
  logic    write_q;
  logic    hresp_q;
  logic    irq_q     [4];
  logic    irq_now   [4];
  logic    bus_req_q;

  function automatic region_e region_of(logic [17:0] address);
    if (address < 18'h0_0100) return REGION_GLOBAL;
    if (address >= 18'h1_0000 && address < 18'h2_0000) return REGION_CHANNEL;
    if (address >= 18'h2_0000 && address < 18'h2_8000) return REGION_CODE;
    if (address >= 18'h3_0000 && address < 18'h3_4000) return REGION_MEAS;
    if (address >= 18'h3_4000 && address < 18'h3_8000) return REGION_ACQ;
    return REGION_NONE;
  endfunction

  covergroup cg_error;
    region: coverpoint region_q {
      bins global_regs = {REGION_GLOBAL};
      bins channel = {REGION_CHANNEL};
      bins code = {REGION_CODE};
      bins meas = {REGION_MEAS};
      bins acq = {REGION_ACQ};
      bins none = {REGION_NONE};
    }
    write: coverpoint write_q;
    region_x_write: cross region, write;
  endgroup

  covergroup cg_irq;
    result: coverpoint irq_now[0] {bins rise = {1'b1};}
    meas: coverpoint irq_now[1] {bins rise = {1'b1};}
    acq: coverpoint irq_now[2] {bins rise = {1'b1};}
    error: coverpoint irq_now[3] {bins rise = {1'b1};}
  endgroup

  // ---------------------------------------------------------------------------
  // ERROR responses by cause
  // ---------------------------------------------------------------------------
  typedef enum logic [5:0] {
    CAUSE_SIZE,
    CAUSE_ALIGN,
    CAUSE_ADDR_GLOBAL,
    CAUSE_ADDR_CHANNEL,
    CAUSE_ADDR_CODE,
    CAUSE_ADDR_RESERVED,
    CAUSE_CTRL_FORMAT,
    CAUSE_RUN_NOT_READY,
    CAUSE_THRESHOLD,
    CAUSE_RECORD_WORD,
    CAUSE_CODE_WORD,
    CAUSE_ROW_WORD,
    CAUSE_ROW_ACTIVE,
    CAUSE_SHADOW_PENDING,
    CAUSE_ROW_CODE_RATE,
    CAUSE_ROW_BAND,
    CAUSE_CMD_VALUE,
    CAUSE_ENABLE_ACTIVE,
    CAUSE_ENABLE_STOPPING,
    CAUSE_ENABLE_PENDING,
    CAUSE_COMMIT_INACTIVE,
    CAUSE_COMMIT_STOPPING,
    CAUSE_COMMIT_PENDING,
    CAUSE_COMMIT_MASK,
    CAUSE_COMMIT_TARGET,
    CAUSE_MEAS_ADDRESS,
    CAUSE_MEAS_CMD_VALUE,
    CAUSE_MEAS_ARM,
    CAUSE_MEAS_LOCKED,
    CAUSE_ACQ_ADDRESS,
    CAUSE_ACQ_CMD_VALUE,
    CAUSE_ACQ_START,
    CAUSE_ACQ_BUSY,
    CAUSE_UNKNOWN
  } cause_e;

  localparam int RATE_CODE_WORD = FREQ_W / 32;

  cause_e cause_now;
  cause_e cause_q;

  covergroup cg_error_cause;
    cause: coverpoint cause_now {
      bins size = {CAUSE_SIZE};
      bins align = {CAUSE_ALIGN};
      bins addr_global = {CAUSE_ADDR_GLOBAL};
      bins addr_channel = {CAUSE_ADDR_CHANNEL};
      bins addr_code = {CAUSE_ADDR_CODE};
      bins addr_reserved = {CAUSE_ADDR_RESERVED};
      bins ctrl_format = {CAUSE_CTRL_FORMAT};
      bins run_not_ready = {CAUSE_RUN_NOT_READY};
      bins threshold = {CAUSE_THRESHOLD};
      bins record_word = {CAUSE_RECORD_WORD};
      bins code_word = {CAUSE_CODE_WORD};
      bins row_word = {CAUSE_ROW_WORD};
      bins row_active = {CAUSE_ROW_ACTIVE};
      bins shadow_pending = {CAUSE_SHADOW_PENDING};
      bins row_code_rate = {CAUSE_ROW_CODE_RATE};
      bins row_band = {CAUSE_ROW_BAND};
      bins cmd_value = {CAUSE_CMD_VALUE};
      bins enable_active = {CAUSE_ENABLE_ACTIVE};
      bins enable_stopping = {CAUSE_ENABLE_STOPPING};
      bins enable_pending = {CAUSE_ENABLE_PENDING};
      bins commit_inactive = {CAUSE_COMMIT_INACTIVE};
      bins commit_stopping = {CAUSE_COMMIT_STOPPING};
      bins commit_pending = {CAUSE_COMMIT_PENDING};
      bins commit_mask = {CAUSE_COMMIT_MASK};
      bins commit_target = {CAUSE_COMMIT_TARGET};
      bins meas_address = {CAUSE_MEAS_ADDRESS};
      bins meas_cmd_value = {CAUSE_MEAS_CMD_VALUE};
      bins meas_arm = {CAUSE_MEAS_ARM};
      bins meas_locked = {CAUSE_MEAS_LOCKED};
      bins acq_address = {CAUSE_ACQ_ADDRESS};
      bins acq_cmd_value = {CAUSE_ACQ_CMD_VALUE};
      bins acq_start = {CAUSE_ACQ_START};
      bins acq_busy = {CAUSE_ACQ_BUSY};
    }
  endgroup

  // Kept apart so that an ERROR that fits no cause above shows as a hit here
  covergroup cg_error_unknown;
    unknown: coverpoint cause_now {bins unknown = {CAUSE_UNKNOWN};}
  endgroup

  function automatic cause_e front_cause();
    if (hsize != 3'b010) return CAUSE_SIZE;
    if (haddr[1:0] != 2'b00) return CAUSE_ALIGN;
    case (region_of(
        haddr[17:0]
    ))
      REGION_GLOBAL:  return CAUSE_ADDR_GLOBAL;
      REGION_CHANNEL: return CAUSE_ADDR_CHANNEL;
      REGION_CODE:    return CAUSE_ADDR_CODE;
      REGION_NONE:    return CAUSE_ADDR_RESERVED;
      default:        return CAUSE_UNKNOWN;
    endcase
  endfunction

  // Taken in the first cycle of a request on the internal bus, while the
  // channel registers still show the state that their decision used. The
  // global checks answer in that same cycle.
  function automatic cause_e bus_cause();
    case (region_of(
        18'(bus_addr)
    ))
      REGION_GLOBAL: begin
        if (bus_addr[11:0] == wb_regs_pkg::REG_CTRL) begin
          if ((bus_wdata[2:1] == 2'b11) || (bus_wdata[4:3] == 2'b11)) return CAUSE_CTRL_FORMAT;
          if (bus_wdata[0]) return CAUSE_RUN_NOT_READY;
          return CAUSE_UNKNOWN;
        end
        if (bus_addr[11:0] == wb_regs_pkg::REG_THRESHOLD) return CAUSE_THRESHOLD;
        return CAUSE_RECORD_WORD;
      end
      REGION_CODE: return CAUSE_CODE_WORD;
      REGION_MEAS: begin
        if (meas_req_error) return CAUSE_MEAS_ADDRESS;
        if (bus_addr[13:0] != wb_regs_pkg::MEAS_CMD) return CAUSE_MEAS_LOCKED;
        if (bus_wdata == wb_regs_pkg::MEAS_ARM) return CAUSE_MEAS_ARM;
        return CAUSE_MEAS_CMD_VALUE;
      end
      REGION_ACQ: return CAUSE_UNKNOWN;
      REGION_CHANNEL: begin
        if (!chan_req) return CAUSE_RECORD_WORD;
        if (chan_page_ok && chan_row && chan_word_ok) begin
          if (!chan_owner_ok) begin
            return (chan_bank == BANK_SHADOW) ? CAUSE_SHADOW_PENDING : CAUSE_ROW_ACTIVE;
          end
          if (!chan_value_ok) begin
            return (32'(bus_addr[5:2]) == RATE_CODE_WORD) ? CAUSE_ROW_CODE_RATE : CAUSE_ROW_BAND;
          end
          return CAUSE_UNKNOWN;
        end
        if (chan_page_ok && (bus_addr[9:0] == wb_regs_pkg::PAGE_CMD)) begin
          if (bus_wdata != wb_regs_pkg::CMD_ENABLE) return CAUSE_CMD_VALUE;
          if (chan_stopping) return CAUSE_ENABLE_STOPPING;
          if (chan_own != OWN_INACTIVE) return CAUSE_ENABLE_ACTIVE;
          if (chan_meas_pending) return CAUSE_ENABLE_PENDING;
          return CAUSE_UNKNOWN;
        end
        if (chan_page_ok && (bus_addr[9:0] == wb_regs_pkg::PAGE_COMMIT)) begin
          if (bus_wdata[COMMIT_MASK_W-1:0] == '0) return CAUSE_COMMIT_MASK;
          if (chan_own == OWN_INACTIVE) return CAUSE_COMMIT_INACTIVE;
          if (chan_stopping) return CAUSE_COMMIT_STOPPING;
          if (chan_commit) return CAUSE_COMMIT_PENDING;
          // past the checks of the request, only the target test can refuse
          return CAUSE_COMMIT_TARGET;
        end
        return CAUSE_ROW_WORD;
      end
      default: return CAUSE_UNKNOWN;
    endcase
  endfunction

  // The acquisition registers answer from their own registered copy of the
  // request, so their cause is read in the answer cycle.
  function automatic cause_e acq_cause();
    if (!acq_known) return CAUSE_ACQ_ADDRESS;
    if (acq_ofs != wb_regs_pkg::ACQ_CMD) return CAUSE_ACQ_BUSY;
    if (acq_wdata == wb_regs_pkg::ACQ_START) return CAUSE_ACQ_START;
    return CAUSE_ACQ_CMD_VALUE;
  endfunction

  covergroup cg_irq_error_l1;
    overflow: coverpoint ev_overflow[0] {bins set = {1'b1};}
    gap: coverpoint ev_gap[0] {bins set = {1'b1};}
  endgroup

  covergroup cg_irq_error_l5;
    overflow: coverpoint ev_overflow[NUM_BANDS-1] {bins set = {1'b1};}
    gap: coverpoint ev_gap[NUM_BANDS-1] {bins set = {1'b1};}
  endgroup

  covergroup cg_irq_error;
    overrun: coverpoint ev_overrun {bins set = {1'b1};}
    acq_error: coverpoint ev_acq_error {bins set = {1'b1};}
  endgroup

  // ---------------------------------------------------------------------------
  // ADC formats
  // ---------------------------------------------------------------------------
  covergroup cg_fmt_l1;
    l1: coverpoint fmt[0] {
      bins sign_mag = {FMT_SIGN_MAG};
      bins offset_bin = {FMT_OFFSET_BIN};
      bins twos_comp = {FMT_TWOS_COMP};
    }
  endgroup

  covergroup cg_fmt_l5;
    l5: coverpoint fmt[NUM_BANDS-1] {
      bins sign_mag = {FMT_SIGN_MAG};
      bins offset_bin = {FMT_OFFSET_BIN};
      bins twos_comp = {FMT_TWOS_COMP};
    }
  endgroup

  // ---------------------------------------------------------------------------
  // Visits, epochs, dumps and measurements
  // ---------------------------------------------------------------------------
  covergroup cg_visit;
    blocks: coverpoint start_nblk {
      bins one = {1};
      bins two_to_3 = {[2 : 3]};
      bins four_to_7 = {[4 : 7]};
      bins eight_to_15 = {[8 : 15]};
      bins sixteen_to_31 = {[16 : 31]};
      bins thirty_two_to_63 = {[32 : 63]};
      bins sixty_four = {64};
    }
    band: coverpoint start_band;
    blocks_x_band: cross blocks, band;
  endgroup

  // A channel whose band differs from the band of its previous visit
  band_e [2**CH_W-1:0] last_band_q;
  logic  [2**CH_W-1:0] visited_q;
  logic                band_change;

  assign band_change = visited_q[start_ch] && (last_band_q[start_ch] != start_band);

  covergroup cg_band_change;
    change: coverpoint band_change {bins same = {1'b0}; bins changed = {1'b1};}
  endgroup

  covergroup cg_epoch;
    sample: coverpoint epoch_ofs;
  endgroup

  covergroup cg_track_dump;
    sample: coverpoint track_ofs;
  endgroup

  covergroup cg_data_dump;
    sample: coverpoint data_ofs;
  endgroup

  covergroup cg_meas;
    sample: coverpoint meas_sample;
  endgroup

  // ---------------------------------------------------------------------------
  // Loop modes and saturation
  // ---------------------------------------------------------------------------
  covergroup cg_loop;
    carrier_order: coverpoint loop_wdata.coef.mode[MODE_CARR3] {
      bins second = {1'b0}; bins third = {1'b1};
    }
    dll_order: coverpoint loop_wdata.coef.mode[MODE_DLL2] {
      bins first = {1'b0}; bins second = {1'b1};
    }
    pll: coverpoint loop_wdata.coef.mode[MODE_PLL4Q] {
      bins costas = {1'b0}; bins four_quadrant = {1'b1};
    }
    fll: coverpoint loop_wdata.coef.mode[MODE_FLL2Q] {
      bins four_quadrant = {1'b0}; bins two_quadrant = {1'b1};
    }
    dll: coverpoint loop_wdata.coef.mode[MODE_DLLPOW] {bins envelope = {1'b0}; bins power = {1'b1};}
    aiding: coverpoint loop_wdata.coef.mode[MODE_AID] {bins off = {1'b0}; bins on = {1'b1};}
    sat_freq: coverpoint loop_wdata.sat[SAT_FREQ] {bins set = {1'b1};}
    sat_accel: coverpoint loop_wdata.sat[SAT_ACCEL] {bins set = {1'b1};}
    sat_code: coverpoint loop_wdata.sat[SAT_CODE] {bins set = {1'b1};}
  endgroup

  // ---------------------------------------------------------------------------
  // Acquisition
  // ---------------------------------------------------------------------------
  covergroup cg_acq_start;
    coherent: coverpoint acq_coh_len {
      bins minimum = {32}; bins middle = {[33 : 5624]}; bins full_snapshot = {5625};
    }
    noncoherent: coverpoint acq_noncoh {bins one = {1}; bins two_up = {[2 : 255]};}
    bands: coverpoint acq_bands {bins l1 = {2'b01}; bins l5 = {2'b10}; bins both = {2'b11};}
    code_src: coverpoint acq_code_src;
  endgroup

  covergroup cg_acq_event;
    abort: coverpoint acq_abort {bins set = {1'b1};}
    error: coverpoint acq_error {bins set = {1'b1};}
  endgroup

  covergroup cg_acq_peak;
    above_peak: coverpoint peak_above_peak;
    in_window: coverpoint peak_in_window;
    above_x_window: cross above_peak, in_window;
  endgroup

  // ---------------------------------------------------------------------------
  // Epochs of each arm
  // ---------------------------------------------------------------------------
  // Arm a sees the leading replica d_a samples late, so its epochs are the
  // leading epochs shifted by DLINE_LEN - d_a, as the prompt's are in the code
  // NCO. The spacings are taken at the same load as the code NCO's.
  logic [   SPACING_W-1:0] el_q;
  logic [   SPACING_W-1:0] vv_q;
  int                      arm_now;
  logic [SAMPLE_OFS_W-1:0] arm_ofs_now;

  covergroup cg_epoch_arm;
    arm: coverpoint arm_now {bins arm[] = {[0 : NUM_ARMS - 1]};}
    sample: coverpoint arm_ofs_now;
    arm_x_sample: cross arm, sample;
  endgroup

  // ---------------------------------------------------------------------------
  // Dump position by kind
  // ---------------------------------------------------------------------------
  typedef enum logic [1:0] {
    KIND_TRACK,
    KIND_DATA,
    KIND_SECONDARY
  } dump_kind_e;

  dump_kind_e                    kind_now;
  logic       [SAMPLE_OFS_W-1:0] kind_ofs_now;

  covergroup cg_dump_kind;
    kind: coverpoint kind_now {
      bins track = {KIND_TRACK}; bins data = {KIND_DATA}; bins secondary = {KIND_SECONDARY};
    }
    sample: coverpoint kind_ofs_now;
    kind_x_sample: cross kind, sample;
  endgroup

  // ---------------------------------------------------------------------------
  // Dump period against the previous period of the channel
  // ---------------------------------------------------------------------------
  localparam int DUMP_POS_W = BLK_IDX_W + SAMPLE_OFS_W;

  logic [   2**CH_W-1:0][DUMP_POS_W-1:0] last_pos_q;
  logic [   2**CH_W-1:0][DUMP_POS_W-1:0] last_period_q;
  logic [   2**CH_W-1:0][     SEQ_W-1:0] last_seq_q;
  logic [   2**CH_W-1:0][           1:0] dumps_q;
  logic [DUMP_POS_W-1:0]                 dump_pos;
  logic [DUMP_POS_W-1:0]                 period;
  logic                                  period_next;

  assign dump_pos    = {track_blk, track_ofs};
  assign period      = dump_pos - last_pos_q[dump_ch];
  assign period_next = (track_seq == last_seq_q[dump_ch] + SEQ_W'(1));

  // Bins compare with 32-bit values, so the change is taken as an int.
  int period_change;

  assign period_change = int'(signed'(period - last_period_q[dump_ch]));

  covergroup cg_dump_period;
    change: coverpoint period_change {bins shortened = {-1}; bins kept = {0}; bins stretched = {1};}
  endgroup

  // ---------------------------------------------------------------------------
  // State of a visit: banks or write-back buffer
  // ---------------------------------------------------------------------------
  covergroup cg_forward;
    source: coverpoint read_forward {bins banks = {1'b0}; bins write_back = {1'b1};}
  endgroup

  // ---------------------------------------------------------------------------
  // Shadow commits at the apply
  // ---------------------------------------------------------------------------
  // The scheduler's merge step holds the dump block less the target. Zero
  // applies on the dump block, one a block before it, and minus one is a
  // target a block after the dump block, which is left for a later dump.
  localparam logic [1:0] LAND_MERGE = 2'd1;

  int land_distance;

  assign land_distance = int'(signed'(land_behind));

  covergroup cg_commit_target;
    distance: coverpoint land_distance {
      bins block_after = {-1};
      bins on_block = {0};
      bins block_before = {1};
      bins further_after = {[$ : -2]};
      bins further_before = {[2 : $]};
    }
    carrier: coverpoint land_commit_mask[GRP_CARR_FREQ] {bins set = {1'b1};}
    distance_x_carrier: cross distance, carrier;
  endgroup

  covergroup cg_commit_groups;
    carr_freq: coverpoint land_mask[GRP_CARR_FREQ] {bins set = {1'b1};}
    code_rate: coverpoint land_mask[GRP_CODE_RATE] {bins set = {1'b1};}
    band: coverpoint land_mask[GRP_BAND] {bins set = {1'b1};}
    epoch_adj: coverpoint land_mask[GRP_EPOCH_ADJ] {bins set = {1'b1};}
    loop: coverpoint land_mask[GRP_LOOP] {bins set = {1'b1};}
    mask: coverpoint land_mask {bins single[] = {1, 2, 4, 8, 16}; bins all = {31};}
  endgroup

  // ---------------------------------------------------------------------------
  // Measurement index against the visits
  // ---------------------------------------------------------------------------
  // A code part still loaded from the dynamic row at the record block was
  // latched in an earlier visit and crossed a state swap.
  typedef enum logic [1:0] {
    CROSS_INSIDE,
    CROSS_BOUNDARY,
    CROSS_SWAP
  } meas_cross_e;

  logic        carried_q;
  meas_cross_e meas_cross;

  always_comb begin
    if (carried_q && !meas_hit_code) meas_cross = CROSS_SWAP;
    else if (issue_first) meas_cross = CROSS_BOUNDARY;
    else meas_cross = CROSS_INSIDE;
  end

  covergroup cg_meas_cross;
    where: coverpoint meas_cross {
      bins mid_visit = {CROSS_INSIDE}; bins boundary = {CROSS_BOUNDARY}; bins swap = {CROSS_SWAP};
    }
    sample: coverpoint meas_set_sample;
    where_x_sample: cross where, sample;
  endgroup

  // ---------------------------------------------------------------------------
  // Loop mode and saturation bits read by the host
  // ---------------------------------------------------------------------------
  int sat_lsb;
  logic sat_read_q;
  logic [LOOP_SAT_W-1:0] sat_read;

  initial begin
    loop_row_t probe;
    probe     = '0;
    probe.sat = LOOP_SAT_W'(1);
    sat_lsb   = 0;
    for (int i = 0; i < $bits(loop_row_t); i++) if (probe[i]) sat_lsb = i;
  end

  assign sat_read = LOOP_SAT_W'(hrdata >> (sat_lsb % 32));

  covergroup cg_loop_mode;
    mode: coverpoint loop_rdata.coef.mode[MODE_HW] {bins software = {1'b0}; bins hardware = {1'b1};}
  endgroup

  covergroup cg_sat_read;
    freq: coverpoint sat_read[SAT_FREQ] {bins set = {1'b1};}
    accel: coverpoint sat_read[SAT_ACCEL] {bins set = {1'b1};}
    code: coverpoint sat_read[SAT_CODE] {bins set = {1'b1};}
  endgroup

  cg_acq_start     acq_start_cov = new;
  cg_acq_event     acq_event_cov = new;
  cg_acq_peak      acq_peak_cov = new;
  cg_error         error_cov = new;
  cg_irq           irq_cov = new;
  cg_fmt_l1        fmt_l1_cov = new;
  cg_fmt_l5        fmt_l5_cov;
  cg_visit         visit_cov = new;
  cg_band_change   band_change_cov = new;
  cg_epoch         epoch_cov = new;
  cg_track_dump    track_cov = new;
  cg_data_dump     data_cov = new;
  cg_meas          meas_cov = new;
  cg_loop          loop_cov = new;
  cg_error_cause   error_cause_cov = new;
  cg_error_unknown error_unknown_cov = new;
  cg_irq_error     irq_error_cov = new;
  cg_irq_error_l1  irq_error_l1_cov = new;
  cg_irq_error_l5  irq_error_l5_cov;
  cg_epoch_arm     epoch_arm_cov = new;
  cg_dump_kind     dump_kind_cov = new;
  cg_dump_period   dump_period_cov = new;
  cg_forward       forward_cov = new;
  cg_commit_target commit_target_cov = new;
  cg_commit_groups commit_groups_cov = new;
  cg_meas_cross    meas_cross_cov = new;
  cg_loop_mode     loop_mode_cov = new;
  cg_sat_read      sat_read_cov = new;

  // ---------------------------------------------------------------------------
  // Sampling
  // ---------------------------------------------------------------------------
  // The L5 group exists in a two-band build only. Built and never sampled in
  // the small build, its bins were written with random counts.
  initial begin
    if (NUM_BANDS > 1) begin
      fmt_l5_cov = new;
      irq_error_l5_cov = new;
    end
  end

  assign irq_now[0] = irq_result && !irq_q[0];
  assign irq_now[1] = irq_meas && !irq_q[1];
  assign irq_now[2] = irq_acq && !irq_q[2];
  assign irq_now[3] = irq_error && !irq_q[3];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      hresp_q <= 1'b0;
      for (int i = 0; i < 4; i++) irq_q[i] <= 1'b0;
    end else begin
      hresp_q  <= hresp;
      irq_q[0] <= irq_result;
      irq_q[1] <= irq_meas;
      irq_q[2] <= irq_acq;
      irq_q[3] <= irq_error;
    end

    if (!rst_n) visited_q <= '0;
    else if (start_valid && start_ready) begin
      visited_q[start_ch]   <= 1'b1;
      last_band_q[start_ch] <= start_band;
    end

    // address phase
    if (hsel && hready && htrans[1]) begin
      region_q <= region_of(haddr[17:0]);
      write_q  <= hwrite;
    end
  end

  // new groups
  always_ff @(posedge clk) begin
    if (!rst_n) bus_req_q <= 1'b0;
    else bus_req_q <= bus_req;
    if (bus_req && !bus_req_q) cause_q <= bus_cause();

    if (setup_load) begin
      el_q <= setup_el;
      vv_q <= setup_vv;
    end

    if (!rst_n) dumps_q <= '0;
    else if (dump_valid && track_valid) begin
      last_pos_q[dump_ch]    <= dump_pos;
      last_period_q[dump_ch] <= period;
      last_seq_q[dump_ch]    <= track_seq;
      dumps_q[dump_ch]       <= (period_next && dumps_q[dump_ch] != 2'd0) ? 2'd2 : 2'd1;
    end

    if (!rst_n) carried_q <= 1'b0;
    else if (setup_load) carried_q <= setup_meas_code;
    else if (meas_hit_code) carried_q <= 1'b0;

    if (!rst_n) sat_read_q <= 1'b0;
    else if (hsel && hready && htrans[1]) begin
      sat_read_q <= !hwrite && (region_of(haddr[17:0]) == REGION_CHANNEL) &&
          (haddr[9:0] == wb_regs_pkg::PAGE_LOOP + 10'(4 * (sat_lsb / 32)));
    end else if (hready) sat_read_q <= 1'b0;
  end

  always @(posedge clk) begin
    if (rst_n) begin
      if (hresp && !hresp_q && !hreadyout) error_cov.sample();
      if (irq_now[0] || irq_now[1] || irq_now[2] || irq_now[3]) irq_cov.sample();
      if (run) begin
        fmt_l1_cov.sample();
        if (fmt_l5_cov != null) fmt_l5_cov.sample();
      end
      if (start_valid && start_ready) begin
        visit_cov.sample();
        band_change_cov.sample();
      end
      if (epoch_valid) epoch_cov.sample();
      if (dump_valid && track_valid) track_cov.sample();
      if (dump_valid && data_valid) data_cov.sample();
      if (meas_rec_valid) meas_cov.sample();
      if (loop_req && loop_we) loop_cov.sample();
      if (acq_start) acq_start_cov.sample();
      if (acq_abort || acq_error) acq_event_cov.sample();
      if (peak_valid && (peak_above_peak || peak_above_second)) acq_peak_cov.sample();

      // ERROR causes
      cause_now = CAUSE_UNKNOWN;
      if (front_take && front_error) cause_now = front_cause();
      else if (bus_done && bus_err && region_of(18'(bus_addr)) == REGION_ACQ)
        cause_now = acq_cause();
      else if (bus_done && bus_err && bus_req && !bus_req_q) cause_now = bus_cause();
      else if (bus_done && bus_err) cause_now = cause_q;
      if ((front_take && front_error) || (bus_done && bus_err)) begin
        error_cause_cov.sample();
        error_unknown_cov.sample();
      end

      if (ev_overrun || ev_acq_error) irq_error_cov.sample();
      if (ev_overflow[0] || ev_gap[0]) irq_error_l1_cov.sample();
      if (irq_error_l5_cov != null && (ev_overflow[NUM_BANDS-1] || ev_gap[NUM_BANDS-1])) begin
        irq_error_l5_cov.sample();
      end

      // epochs and dumps
      if (issue_block) begin
        for (int a = 0; a < NUM_ARMS; a++) begin
          logic [BLOCK_SAMPLES-1:0] arm_epochs;
          arm_epochs =
              BLOCK_SAMPLES'(epoch_ext >> (DLINE_LEN - int'(arm_delay(NUM_ARMS, a, el_q, vv_q))));
          for (int i = 0; i < BLOCK_SAMPLES; i++) begin
            if (arm_epochs[i]) begin
              arm_now     = a;
              arm_ofs_now = SAMPLE_OFS_W'(i);
              epoch_arm_cov.sample();
            end
          end
        end
      end
      if (dump_valid && track_valid) begin
        kind_now     = KIND_TRACK;
        kind_ofs_now = track_ofs;
        dump_kind_cov.sample();
        if (period_next && dumps_q[dump_ch] == 2'd2) dump_period_cov.sample();
      end
      if (dump_valid && data_valid) begin
        kind_now     = KIND_DATA;
        kind_ofs_now = data_ofs;
        dump_kind_cov.sample();
      end
      // Epoch bit 8 is sample 0 of the next block.
      if (sec_step && sec_wrap) begin
        for (int i = 1; i <= BLOCK_SAMPLES; i++) begin
          if (lead_epoch[i]) begin
            kind_now     = KIND_SECONDARY;
            kind_ofs_now = SAMPLE_OFS_W'(i);
            dump_kind_cov.sample();
          end
        end
      end

      // visits, commits and measurements
      if (read_go) forward_cov.sample();
      if (land_state == LAND_MERGE) commit_target_cov.sample();
      if (land_applied) commit_groups_cov.sample();
      if (meas_hit_rec) meas_cross_cov.sample();

      // loop
      if (loop_rvalid) loop_mode_cov.sample();
      if (sat_read_q && hready && !hresp) sat_read_cov.sample();
    end
  end
endmodule

bind wb_gnss_top wb_tb_cover #(
    .NUM_ARMS (NUM_ARMS),
    .NUM_BANDS(NUM_BANDS)
) u_tb_cover (
    .clk              (clk),
    .rst_n            (rst_n),
    .hsel             (HSEL),
    .hready           (HREADY),
    .htrans           (HTRANS),
    .hwrite           (HWRITE),
    .haddr            (HADDR),
    .hsize            (HSIZE),
    .hrdata           (HRDATA),
    .hreadyout        (HREADYOUT),
    .hresp            (HRESP),
    .irq_result       (irq_result),
    .irq_meas         (irq_meas),
    .irq_acq          (irq_acq),
    .irq_error        (irq_error),
    .front_take       (u_host.u_ahb.take),
    .front_error      (u_host.u_ahb.bad_form || u_host.u_ahb.look_error),
    .bus_req          (u_host.u_ahb.unit_req_q != '0),
    .bus_done         (u_host.u_ahb.answer_done),
    .bus_err          (u_host.u_ahb.answer_err),
    .bus_addr         (chan_regs.req ? chan_regs.addr : result_regs.req ? result_regs.addr
        : code_regs.req ? code_regs.addr : meas_regs.req ? meas_regs.addr
        : acq_regs.req ? acq_regs.addr : u_host.checked.addr),
    .bus_wdata        (chan_regs.req ? chan_regs.wdata : result_regs.req ? result_regs.wdata
        : code_regs.req ? code_regs.wdata : meas_regs.req ? meas_regs.wdata
        : acq_regs.req ? acq_regs.wdata : u_host.checked.wdata),
    .chan_req         (chan_regs.req),
    .chan_page_ok     (u_sched.u_core.u_regs.req_page_ok),
    .chan_row         (u_sched.u_core.u_regs.req_row),
    .chan_word_ok     (u_sched.u_core.u_regs.req_word_ok),
    .chan_owner_ok    (u_sched.u_core.u_regs.req_owner_ok),
    .chan_value_ok    (u_sched.u_core.u_regs.req_value_ok),
    .chan_bank        (u_sched.u_core.u_regs.req_bank),
    .chan_own         (u_sched.u_core.u_regs.own[u_sched.u_core.u_regs.req_idx]),
    .chan_stopping    (u_sched.u_core.u_regs.stopping[u_sched.u_core.u_regs.req_idx]),
    .chan_commit      (u_sched.u_core.u_regs.commit[u_sched.u_core.u_regs.req_idx]),
    .chan_meas_pending(u_sched.u_core.u_regs.meas_pending[u_sched.u_core.u_regs.req_idx]),
    .meas_req_error   (u_meas.req_error),
    .acq_known        (u_acq.u_regs.is_known),
    .acq_ofs          (14'(u_acq.u_regs.ofs_q)),
    .acq_wdata        (u_acq.u_regs.wdata_q),
    .ev_overflow      (csr.ev_overflow),
    .ev_gap           (csr.ev_gap),
    .ev_overrun       (csr.ev_overrun),
    .ev_acq_error     (csr.ev_acq_error),
    .run              (csr.run),
    .fmt              (csr.fmt),
    .start_valid      (visit.start_valid),
    .start_ready      (visit.start_ready),
    .start_ch         (visit.start_ch),
    .start_nblk       (visit.start_nblk),
    .start_band       (visit.start_rate.band),
    .read_go          (u_sched.u_core.u_visit.issue_go),
    .read_forward     (u_sched.u_core.u_visit.issue_fwd_q),
    .land_state       (u_sched.u_core.u_visit.land_q),
    .land_behind      (u_sched.u_core.u_visit.behind),
    .land_commit_mask (u_sched.u_core.u_visit.shadow.commit_mask),
    .land_applied     (u_sched.u_core.u_visit.land_applied),
    .land_mask        (u_sched.u_core.u_visit.land_mask),
    .epoch_valid      (u_engine.marker_bus.pe_valid),
    .epoch_ofs        (u_engine.marker_bus.pe_ofs),
    .setup_load       (u_engine.setup_bus.load),
    .setup_el         (u_engine.setup_bus.cfg.el_spacing),
    .setup_vv         (u_engine.setup_bus.cfg.vv_spacing),
    .setup_meas_code  (u_engine.setup_bus.dyn.meas_code_valid),
    .issue_block      (u_engine.issue_bus.tok_block),
    .issue_first      (u_engine.issue_bus.tok_first),
    .epoch_ext        (u_engine.u_code_nco.epoch_ext),
    .lead_epoch       (u_engine.marker_bus.epoch),
    .sec_step         (u_engine.u_code_gen.sec_step),
    .sec_wrap         (u_engine.u_code_gen.sec_inc == '0),
    .dump_valid       (dump.ch_valid),
    .dump_ch          (dump.ch),
    .track_blk        (dump.track_hdr.blk),
    .track_seq        (dump.track_hdr.seq),
    .track_valid      (dump.track_valid),
    .track_ofs        (dump.track_hdr.offset),
    .data_valid       (dump.data_valid),
    .data_ofs         (dump.data_hdr.offset),
    .meas_rec_valid   (meas.rec_valid),
    .meas_sample      (meas.sample),
    .meas_hit_code    (u_engine.u_meas_latch.hit_code),
    .meas_hit_rec     (u_engine.u_meas_latch.hit_rec),
    .meas_set_sample  (u_engine.latch_bus.set_sample),
    .loop_req         (loop_row.req),
    .loop_we          (loop_row.we),
    .loop_wdata       (loop_row.wdata),
    .loop_rvalid      (loop_row.rvalid),
    .loop_rdata       (loop_row.rdata),
    .acq_start        (u_acq.u_regs.start),
    .acq_abort        (u_acq.u_regs.abort),
    .acq_error        (u_acq.u_regs.ev_acq_error),
    .acq_bands        (2'(u_acq.u_regs.capture_bands)),
    .acq_code_src     (u_acq.u_regs.code_cfg.code_src),
    .acq_coh_len      (u_acq.u_regs.coh_len),
    .acq_noncoh       (u_acq.u_regs.noncoh),
    .peak_valid       (u_acq.u_peak.c1_valid),
    .peak_above_peak  (u_acq.u_peak.c1_above_peak),
    .peak_above_second(u_acq.u_peak.c1_above_second),
    .peak_in_window   (u_acq.u_peak.in_window)
);
`endif
