// =============================================================================
// wb_tb_cover.sv : top-level functional covergroups
// =============================================================================
// Compiled by make coverage only. The ports of wb_gnss_top are sampled where
// they show an event, and the unit boundaries inside it where they do not.
`ifdef WB_COVERAGE
module wb_tb_cover
  import wb_pkg::*;
#(
    parameter int NUM_BANDS = 2
) (
    input logic                         clk,
    input logic                         rst_n,
    // AHB-Lite and interrupts
    input logic                         hsel,
    input logic                         hready,
    input logic      [             1:0] htrans,
    input logic                         hwrite,
    input logic      [            31:0] haddr,
    input logic                         hreadyout,
    input logic                         hresp,
    input logic                         irq_result,
    input logic                         irq_meas,
    input logic                         irq_acq,
    input logic                         irq_error,
    // ingest
    input logic                         run,
    input adc_fmt_e  [   NUM_BANDS-1:0] fmt,
    // visit start
    input logic                         start_valid,
    input logic                         start_ready,
    input logic      [        CH_W-1:0] start_ch,
    input logic      [ VISIT_CNT_W-1:0] start_nblk,
    input band_e                        start_band,
    // prompt epoch of the issued block
    input logic                         epoch_valid,
    input logic      [SAMPLE_OFS_W-1:0] epoch_ofs,
    // dumps
    input logic                         dump_valid,
    input logic                         track_valid,
    input logic      [SAMPLE_OFS_W-1:0] track_ofs,
    input logic                         data_valid,
    input logic      [SAMPLE_OFS_W-1:0] data_ofs,
    // measurement records
    input logic                         meas_rec_valid,
    input logic      [SAMPLE_OFS_W-1:0] meas_sample,
    // loop row write-back
    input logic                         loop_req,
    input logic                         loop_we,
    input loop_row_t                    loop_wdata,
    // acquisition
    input logic                         acq_start,
    input logic                         acq_abort,
    input logic                         acq_error,
    input logic      [             1:0] acq_bands,
    input code_src_e                    acq_code_src,
    input logic      [            12:0] acq_coh_len,
    input logic      [             7:0] acq_noncoh,
    input logic                         peak_valid,
    input logic                         peak_above_peak,
    input logic                         peak_above_second,
    input logic                         peak_in_window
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
  logic    irq_q    [4];
  logic    irq_now  [4];

  function automatic region_e region_of(logic [17:0] address);
    if (address < 18'h0_0100) return REGION_GLOBAL;
    if (address >= 18'h1_0000 && address < 18'h2_0000) return REGION_CHANNEL;
    if (address >= 18'h2_0000 && address < 18'h2_8000) return REGION_CODE;
    if (address >= 18'h3_0000 && address < 18'h3_4000) return REGION_MEAS;
    if (address >= 18'h3_4000 && address < 18'h3_8000) return REGION_ACQ;
    return REGION_NONE;
  endfunction

  covergroup cg_error;
    region: coverpoint region_q;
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
      bins one = {1}; bins two_to_19 = {[2 : 19]}; bins twenty_up = {[20 : 8191]};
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

  cg_acq_start   acq_start_cov = new;
  cg_acq_event   acq_event_cov = new;
  cg_acq_peak    acq_peak_cov = new;
  cg_error       error_cov = new;
  cg_irq         irq_cov = new;
  cg_fmt_l1      fmt_l1_cov = new;
  cg_fmt_l5      fmt_l5_cov;
  cg_visit       visit_cov = new;
  cg_band_change band_change_cov = new;
  cg_epoch       epoch_cov = new;
  cg_track_dump  track_cov = new;
  cg_data_dump   data_cov = new;
  cg_meas        meas_cov = new;
  cg_loop        loop_cov = new;

  // ---------------------------------------------------------------------------
  // Sampling
  // ---------------------------------------------------------------------------
  // The L5 group exists in a two-band build only. Built and never sampled in
  // the small build, its bins were written with random counts.
  initial if (NUM_BANDS > 1) fmt_l5_cov = new;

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
    end
  end
endmodule

bind wb_gnss_top wb_tb_cover #(
    .NUM_BANDS(NUM_BANDS)
) u_tb_cover (
    .clk              (clk),
    .rst_n            (rst_n),
    .hsel             (HSEL),
    .hready           (HREADY),
    .htrans           (HTRANS),
    .hwrite           (HWRITE),
    .haddr            (HADDR),
    .hreadyout        (HREADYOUT),
    .hresp            (HRESP),
    .irq_result       (irq_result),
    .irq_meas         (irq_meas),
    .irq_acq          (irq_acq),
    .irq_error        (irq_error),
    .run              (csr.run),
    .fmt              (csr.fmt),
    .start_valid      (visit.start_valid),
    .start_ready      (visit.start_ready),
    .start_ch         (visit.start_ch),
    .start_nblk       (visit.start_nblk),
    .start_band       (visit.start_rate.band),
    .epoch_valid      (u_engine.marker_bus.pe_valid),
    .epoch_ofs        (u_engine.marker_bus.pe_ofs),
    .dump_valid       (dump.ch_valid),
    .track_valid      (dump.track_valid),
    .track_ofs        (dump.track_hdr.offset),
    .data_valid       (dump.data_valid),
    .data_ofs         (dump.data_hdr.offset),
    .meas_rec_valid   (meas.rec_valid),
    .meas_sample      (meas.sample),
    .loop_req         (loop_row.req),
    .loop_we          (loop_row.we),
    .loop_wdata       (loop_row.wdata),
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
