// =============================================================================
// wb_engine_lint_top.sv : flat-port wrapper of the engine for lint
// =============================================================================
module wb_engine_lint_top
  import wb_pkg::*;
  import wb_cfg_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // visit
    input  logic                             start_valid,
    output logic                             start_ready,
    input  logic      [            CH_W-1:0] start_ch,
    input  logic      [     VISIT_CNT_W-1:0] start_nblk,
    input  cfg_row_t                         start_cfg,
    input  rate_row_t                        start_rate,
    input  dyn_row_t                         start_dyn,
    input  logic      [NUM_ARMS*2*ACC_W-1:0] start_acc,
    input  sec_row_t                         start_sec,
    input  logic      [    NUM_CHANNELS-1:0] stop_mask,
    output logic                             blk_valid,
    output logic      [            CH_W-1:0] blk_ch,
    output logic      [       BLK_IDX_W-1:0] blk_idx,
    output logic                             end_valid,
    output logic      [            CH_W-1:0] end_ch,
    output logic      [     VISIT_CNT_W-1:0] end_nblk,
    output logic                             end_track_dump,
    output logic                             end_stopped,
    output logic      [       BLK_IDX_W-1:0] end_dump_blk,
    output dyn_row_t                         end_dyn,
    output logic      [NUM_ARMS*2*ACC_W-1:0] end_acc,

    // ring
    output logic                        rd_en,
    output band_e                       rd_band,
    output logic    [  RING_ADDR_W-1:0] rd_addr,
    input  sample_t [BLOCK_SAMPLES-1:0] rd_data,

    // dumps
    output logic                                                               dump_ch_valid,
    output logic      [                                              CH_W-1:0] dump_ch,
    output logic                                                               track_valid,
    output dump_hdr_t                                                          track_hdr,
    output logic      [((NUM_ARMS > 3) ? NUM_ARMS - 1 : NUM_ARMS)*2*ACC_W-1:0] track_vals,
    output logic                                                               data_valid,
    output dump_hdr_t                                                          data_hdr,
    output logic      [                                           2*ACC_W-1:0] data_vals,

    // measurement
    input  logic [   BLK_IDX_W-1:0] meas_blk,
    input  logic [SAMPLE_OFS_W-1:0] meas_sample,
    input  logic [NUM_CHANNELS-1:0] meas_pending,
    output logic                    meas_code_valid,
    output logic [        CH_W-1:0] meas_code_ch,
    output logic                    meas_rec_valid,
    output logic [        CH_W-1:0] meas_rec_ch,
    output logic                    meas_rec_code_valid,
    output logic [      CHIP_W-1:0] meas_rec_chip,
    output logic [      FRAC_W-1:0] meas_rec_frac,
    output logic [   SEC_IDX_W-1:0] meas_rec_sec_idx,
    output logic [  PRIM_CNT_W-1:0] meas_rec_prim_cnt,
    output logic [     CYCLE_W-1:0] meas_rec_cycles,
    output logic [     PHASE_W-1:0] meas_rec_phase,

    // code RAM host window and acquisition port
    input  logic                   host_req,
    input  logic                   host_we,
    input  logic [    HADDR_W-1:0] host_addr,
    input  logic [           31:0] host_wdata,
    output logic                   host_done,
    output logic                   host_err,
    output logic [           31:0] host_rdata,
    input  logic                   acq_req,
    input  logic [           12:0] acq_addr,
    output logic                   acq_gnt,
    output logic                   acq_rvalid,
    output logic [CODE_WORD_W-1:0] acq_rdata
);

  wb_visit_if #(
      .NUM_CHANNELS(NUM_CHANNELS),
      .NUM_ARMS    (NUM_ARMS)
  ) visit ();
  wb_ring_rd_if #(.NUM_BANDS(NUM_BANDS)) ring ();
  wb_coderam_if code ();
  wb_coderam_if acq ();
  wb_dump_if #(.NUM_ARMS(NUM_ARMS)) dump ();
  wb_reg_if host ();

  assign visit.start_valid = start_valid;
  assign visit.start_ch    = start_ch;
  assign visit.start_nblk  = start_nblk;
  assign visit.start_cfg   = start_cfg;
  assign visit.start_rate  = start_rate;
  assign visit.start_dyn   = start_dyn;
  assign visit.start_acc   = start_acc;
  assign visit.start_sec   = start_sec;
  assign visit.stop_mask   = stop_mask;
  assign start_ready       = visit.start_ready;
  assign blk_valid         = visit.blk_valid;
  assign blk_ch            = visit.blk_ch;
  assign blk_idx           = visit.blk_idx;
  assign end_valid         = visit.end_valid;
  assign end_ch            = visit.end_ch;
  assign end_nblk          = visit.end_nblk;
  assign end_track_dump    = visit.end_track_dump;
  assign end_stopped       = visit.end_stopped;
  assign end_dump_blk      = visit.end_dump_blk;
  assign end_dyn           = visit.end_dyn;
  assign end_acc           = visit.end_acc;

  assign rd_en             = ring.rd_en;
  assign rd_band           = ring.rd_band;
  assign rd_addr           = ring.rd_addr;
  assign ring.rd_data      = rd_data;
  assign ring.head         = '0;

  assign dump_ch_valid     = dump.ch_valid;
  assign dump_ch           = dump.ch;
  assign track_valid       = dump.track_valid;
  assign track_hdr         = dump.track_hdr;
  assign track_vals        = dump.track_vals;
  assign data_valid        = dump.data_valid;
  assign data_hdr          = dump.data_hdr;
  assign data_vals         = dump.data_vals;

  assign host.req          = host_req;
  assign host.we           = host_we;
  assign host.addr         = host_addr;
  assign host.wdata        = host_wdata;
  assign host_done         = host.done;
  assign host_err          = host.err;
  assign host_rdata        = host.rdata;

  assign acq.req           = acq_req;
  assign acq.we            = 1'b0;
  assign acq.addr          = acq_addr;
  assign acq.wdata         = '0;
  assign acq_gnt           = acq.gnt;
  assign acq_rvalid        = acq.rvalid;
  assign acq_rdata         = acq.rdata;

  wb_meas_if #(.NUM_CHANNELS(NUM_CHANNELS)) meas ();

  assign meas.blk            = meas_blk;
  assign meas.sample         = meas_sample;
  assign meas.pending        = meas_pending;
  assign meas_code_valid     = meas.code_valid;
  assign meas_code_ch        = meas.code_ch;
  assign meas_rec_valid      = meas.rec_valid;
  assign meas_rec_ch         = meas.rec_ch;
  assign meas_rec_code_valid = meas.rec_code_valid;
  assign meas_rec_chip       = meas.rec_chip;
  assign meas_rec_frac       = meas.rec_frac;
  assign meas_rec_sec_idx    = meas.rec_sec_idx;
  assign meas_rec_prim_cnt   = meas.rec_prim_cnt;
  assign meas_rec_cycles     = meas.rec_cycles;
  assign meas_rec_phase      = meas.rec_phase;

  wb_engine #(
      .NUM_CHANNELS(NUM_CHANNELS),
      .NUM_ARMS    (NUM_ARMS),
      .NUM_BANDS   (NUM_BANDS),
      .CODE_SLOTS  (CODE_SLOTS)
  ) u_engine (
      .clk  (clk),
      .rst_n(rst_n),
      .visit(visit),
      .ring (ring),
      .code (code),
      .dump (dump),
      .meas (meas.engine)
  );

  wb_code_ram #(
      .CODE_SLOTS(CODE_SLOTS)
  ) u_code_ram (
      .clk   (clk),
      .rst_n (rst_n),
      .engine(code),
      .acq   (acq),
      .host  (host)
  );

endmodule
