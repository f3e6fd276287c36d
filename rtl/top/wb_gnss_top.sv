// =============================================================================
// wb_gnss_top.sv : Whitebeam-GNSS baseband top level
// =============================================================================
module wb_gnss_top
  import wb_pkg::*;
#(
    parameter int NUM_CHANNELS = wb_cfg_pkg::NUM_CHANNELS,
    parameter int NUM_ARMS     = wb_cfg_pkg::NUM_ARMS,
    parameter int NUM_BANDS    = wb_cfg_pkg::NUM_BANDS,
    parameter int CODE_SLOTS   = wb_cfg_pkg::CODE_SLOTS
) (
    input  logic        clk,
    input  logic        rst_n,
    input  logic        adc_clk,
    input  logic        adc_rst_n,
    input  logic [ 1:0] adc_l1,
    input  logic [ 1:0] adc_l5,
    input  logic        HSEL,
    input  logic [31:0] HADDR,
    input  logic [ 1:0] HTRANS,
    input  logic        HWRITE,
    input  logic [ 2:0] HSIZE,
    input  logic [ 2:0] HBURST,
    input  logic [ 3:0] HPROT,
    input  logic [31:0] HWDATA,
    input  logic        HREADY,
    output logic        HREADYOUT,
    output logic        HRESP,
    output logic [31:0] HRDATA,
    output logic        irq_result,
    output logic        irq_meas,
    output logic        irq_acq,
    output logic        irq_error
);

  // the code RAM ports carry the large build's word address in every build
  localparam int CODE_ADDR_W = wb_engine_pkg::CODE_ADDR_W;
  localparam int TRACK_ARMS = (NUM_ARMS == MAX_ARMS) ? NUM_ARMS - 1 : NUM_ARMS;
  localparam int TRACK_REC_W = $bits(dump_hdr_t) + 2 * TRACK_ARMS * ACC_W;

  // ---------------------------------------------------------------------------
  // Unit boundaries
  // ---------------------------------------------------------------------------
  wb_csr_if #(
      .NUM_CHANNELS(NUM_CHANNELS),
      .NUM_BANDS   (NUM_BANDS)
  ) csr ();

  wb_ring_rd_if #(.NUM_BANDS(NUM_BANDS)) ring ();

  wb_snap_if #(.NUM_BANDS(NUM_BANDS)) snap ();

  wb_visit_if #(
      .NUM_CHANNELS(NUM_CHANNELS),
      .NUM_ARMS    (NUM_ARMS)
  ) visit ();

  wb_dump_if #(.NUM_ARMS(NUM_ARMS)) dump ();

  wb_meas_if #(.NUM_CHANNELS(NUM_CHANNELS)) meas ();

  wb_reg_if chan_regs ();
  wb_reg_if result_regs ();
  wb_reg_if code_regs ();
  wb_reg_if meas_regs ();
  wb_reg_if acq_regs ();

  wb_coderam_if #(.ADDR_W(CODE_ADDR_W)) code_engine ();
  wb_coderam_if #(.ADDR_W(CODE_ADDR_W)) code_acq ();

  wb_bank_if #(.WIDTH(RATE_ROW_W)) loop_rate ();
  wb_bank_if #(.WIDTH(LOOP_ROW_W)) loop_row ();
  wb_rec_rd_if #(.RECORD_W(TRACK_REC_W)) loop_record ();
  wb_loop_req_if #(.NUM_CHANNELS(NUM_CHANNELS)) loop_req ();

  // ---------------------------------------------------------------------------
  // Core reset distribution
  // ---------------------------------------------------------------------------
  // Every unit behind the AHB slave takes rst_n from a register of its own, so
  // the reset crosses to a unit within the budget of any other signal between
  // two units. These units enter and leave reset one clk edge after the
  // slave, whose requests reach them through registers.
  typedef enum int {
    RST_INGEST,
    RST_SCHED,
    RST_ENGINE,
    RST_CODE_RAM,
    RST_DUMP,
    RST_LOOP,
    RST_MEAS,
    RST_ACQ,
    RST_UNITS
  } unit_rst_e;

  logic [RST_UNITS-1:0] unit_rst_n;

  for (genvar u = 0; u < RST_UNITS; u++) begin : g_unit_rst
    wb_port_reg #(
        .HAS_RESET (1'b0),
        .HAS_ENABLE(1'b0)
    ) u_rst (
        .clk  (clk),
        .rst_n(1'b1),
        .en   (1'b1),
        .d    (rst_n),
        .q    (unit_rst_n[u])
    );
  end

  // ---------------------------------------------------------------------------
  // Sample ingest
  // ---------------------------------------------------------------------------
  wb_ingest #(
      .NUM_BANDS(NUM_BANDS)
  ) u_ingest (
      .clk      (clk),
      .rst_n    (unit_rst_n[RST_INGEST]),
      .adc_clk  (adc_clk),
      .adc_rst_n(adc_rst_n),
      .adc_l1   (adc_l1),
      .adc_l5   (adc_l5),
      .csr      (csr.ingest),
      .ring     (ring.ingest),
      .snap     (snap.ingest)
  );

  // ---------------------------------------------------------------------------
  // Scheduler and state banks
  // ---------------------------------------------------------------------------
  wb_sched #(
      .NUM_CHANNELS(NUM_CHANNELS),
      .NUM_ARMS    (NUM_ARMS),
      .NUM_BANDS   (NUM_BANDS),
      .CODE_SLOTS  (CODE_SLOTS)
  ) u_sched (
      .clk      (clk),
      .rst_n    (unit_rst_n[RST_SCHED]),
      .visit    (visit.sched),
      .csr      (csr.sched),
      .regs     (chan_regs.slave),
      .loop_rate(loop_rate.bank),
      .loop_row (loop_row.bank),
      .loop_req (loop_req.sched),
      .meas     (meas.sched)
  );

  // ---------------------------------------------------------------------------
  // Engine and code RAM
  // ---------------------------------------------------------------------------
  wb_engine #(
      .NUM_CHANNELS(NUM_CHANNELS),
      .NUM_ARMS    (NUM_ARMS),
      .NUM_BANDS   (NUM_BANDS),
      .CODE_SLOTS  (CODE_SLOTS)
  ) u_engine (
      .clk  (clk),
      .rst_n(unit_rst_n[RST_ENGINE]),
      .visit(visit.engine),
      .ring (ring.engine),
      .code (code_engine.client),
      .dump (dump.engine),
      .meas (meas.engine)
  );

  wb_code_ram #(
      .CODE_SLOTS(CODE_SLOTS)
  ) u_code_ram (
      .clk   (clk),
      .rst_n (unit_rst_n[RST_CODE_RAM]),
      .engine(code_engine.ram),
      .acq   (code_acq.ram),
      .host  (code_regs.slave)
  );

  // ---------------------------------------------------------------------------
  // Dump and results
  // ---------------------------------------------------------------------------
  wb_dump_results #(
      .NUM_CHANNELS(NUM_CHANNELS),
      .NUM_ARMS    (NUM_ARMS)
  ) u_dump (
      .clk  (clk),
      .rst_n(unit_rst_n[RST_DUMP]),
      .dump (dump.dump),
      .loop (loop_record.server),
      .regs (result_regs.slave),
      .csr  (csr.dump)
  );

  // ---------------------------------------------------------------------------
  // Host
  // ---------------------------------------------------------------------------
  wb_host #(
      .NUM_CHANNELS(NUM_CHANNELS),
      .NUM_ARMS    (NUM_ARMS),
      .NUM_BANDS   (NUM_BANDS),
      .CODE_SLOTS  (CODE_SLOTS)
  ) u_host (
      .clk       (clk),
      .rst_n     (rst_n),
      .HSEL      (HSEL),
      .HADDR     (HADDR),
      .HTRANS    (HTRANS),
      .HWRITE    (HWRITE),
      .HSIZE     (HSIZE),
      .HBURST    (HBURST),
      .HPROT     (HPROT),
      .HWDATA    (HWDATA),
      .HREADY    (HREADY),
      .HREADYOUT (HREADYOUT),
      .HRESP     (HRESP),
      .HRDATA    (HRDATA),
      .csr       (csr.host),
      .chan      (chan_regs.master),
      .results   (result_regs.master),
      .code      (code_regs.master),
      .meas      (meas_regs.master),
      .acq       (acq_regs.master),
      .irq_result(irq_result),
      .irq_meas  (irq_meas),
      .irq_acq   (irq_acq),
      .irq_error (irq_error)
  );

  // ---------------------------------------------------------------------------
  // Loop assist
  // ---------------------------------------------------------------------------
  wb_loop_assist #(
      .NUM_CHANNELS(NUM_CHANNELS),
      .NUM_ARMS    (NUM_ARMS),
      .NUM_BANDS   (NUM_BANDS)
  ) u_loop (
      .clk      (clk),
      .rst_n    (unit_rst_n[RST_LOOP]),
      .req      (loop_req.loop),
      .rate_port(loop_rate.master),
      .loop_port(loop_row.master),
      .rec      (loop_record.client),
      .if_word  (csr.if_word)
  );

  // ---------------------------------------------------------------------------
  // Measurement
  // ---------------------------------------------------------------------------
  wb_meas #(
      .NUM_CHANNELS(NUM_CHANNELS),
      .NUM_BANDS   (NUM_BANDS)
  ) u_meas (
      .clk  (clk),
      .rst_n(unit_rst_n[RST_MEAS]),
      .regs (meas_regs.slave),
      .csr  (csr.meas),
      .meas (meas.meas)
  );

  // ---------------------------------------------------------------------------
  // Acquisition
  // ---------------------------------------------------------------------------
  wb_acq #(
      .NUM_BANDS  (NUM_BANDS),
      .CODE_SLOTS (CODE_SLOTS),
      .CODE_ADDR_W(CODE_ADDR_W)
  ) u_acq (
      .clk  (clk),
      .rst_n(unit_rst_n[RST_ACQ]),
      .regs (acq_regs.slave),
      .csr  (csr.acq),
      .snap (snap.acq),
      .code (code_acq.client)
  );

endmodule
