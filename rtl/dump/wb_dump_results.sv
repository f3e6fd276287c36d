// =============================================================================
// wb_dump_results.sv : dump records, result buffers and host reads
// =============================================================================
module wb_dump_results
  import wb_pkg::*;
  import wb_regs_pkg::*;
#(
    parameter int NUM_CHANNELS = 64,
    parameter int NUM_ARMS     = 6
) (
    input logic               clk,
    input logic               rst_n,
          wb_dump_if.dump     dump,
          wb_rec_rd_if.server loop,
          wb_reg_if.slave     regs,
          wb_csr_if.dump      csr
);

  localparam bit HAS_DATA = (NUM_ARMS == MAX_ARMS);
  localparam int TRACK_ARMS = HAS_DATA ? NUM_ARMS - 1 : NUM_ARMS;
  localparam int HDR_W = $bits(dump_hdr_t);
  localparam int TRACK_VALS = 2 * TRACK_ARMS;
  localparam int DATA_VALS = 2;
  localparam int TRACK_REC_W = HDR_W + TRACK_VALS * ACC_W;
  localparam int DATA_REC_W = HDR_W + DATA_VALS * ACC_W;
  localparam int HDR_WORDS = 2;
  localparam int TRACK_WORDS = HDR_WORDS + TRACK_VALS;
  localparam int DATA_WORDS = HDR_WORDS + DATA_VALS;
  localparam int WORD_W = 5;
  localparam int BITMAP_W = 32;

  localparam logic [1:0] REGION_GLOBAL = 2'b00;
  localparam logic [1:0] REGION_CHAN = 2'b01;
  localparam logic [2:0] PAGE_SEL_TRACK = 3'b100;
  localparam logic [2:0] PAGE_SEL_DATA = 3'b101;

  // ---------------------------------------------------------------------------
  // Request decode
  // ---------------------------------------------------------------------------
  logic [       CH_W-1:0] req_ch;
  logic [CHAN_PAGE_W-1:0] req_page;
  logic [     WORD_W-1:0] req_word;
  logic                   req_ch_ok;
  logic                   req_track;
  logic                   req_data;
  logic                   req_record;
  logic                   req_ready;
  logic [           11:0] req_global;

  assign req_ch = regs.addr[CHAN_PAGE_W+:CH_W];
  assign req_page = regs.addr[CHAN_PAGE_W-1:0];
  assign req_word = req_page[WORD_W+1:2];
  assign req_global = regs.addr[11:0];
  assign req_ch_ok = (32'(req_ch) < NUM_CHANNELS);

  assign req_track  = (regs.addr[17:16] == REGION_CHAN) && req_ch_ok && (req_page[1:0] == 2'b00)
                      && (req_page[9:7] == PAGE_SEL_TRACK) && (32'(req_word) < TRACK_WORDS);
  assign req_data   = HAS_DATA && (regs.addr[17:16] == REGION_CHAN) && req_ch_ok
                      && (req_page[1:0] == 2'b00) && (req_page[9:7] == PAGE_SEL_DATA)
                      && (32'(req_word) < DATA_WORDS);
  assign req_record = req_track || req_data;
  assign req_ready  = (regs.addr[17:16] == REGION_GLOBAL) && (regs.addr[15:12] == 4'd0)
                      && ((req_global == REG_TRACK_READY_LO) || (req_global == REG_TRACK_READY_HI)
                       || (req_global == REG_DATA_READY_LO) || (req_global == REG_DATA_READY_HI));

  // ---------------------------------------------------------------------------
  // Request sequencing
  // ---------------------------------------------------------------------------
  // A record read is granted a RAM slot and answered one cycle later. Every
  // other access is answered in the cycle it is seen.
  logic                 busy_q;
  stream_e              busy_stream_q;
  logic    [WORD_W-1:0] busy_word_q;
  logic                 ev_result_q;

  logic                 open;
  logic                 read_record;
  logic                 track_grant;
  logic                 data_grant;
  logic                 answer_now;

  assign open        = regs.req && !busy_q;
  assign read_record = open && req_record && !regs.we;
  assign answer_now  = open && !read_record;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy_q        <= 1'b0;
      busy_stream_q <= STREAM_TRACK;
      busy_word_q   <= '0;
    end else begin
      busy_q <= track_grant || data_grant;
      if (track_grant || data_grant) begin
        busy_stream_q <= data_grant ? STREAM_DATA : STREAM_TRACK;
        busy_word_q   <= req_word;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Ready bitmaps
  // ---------------------------------------------------------------------------
  logic [NUM_CHANNELS-1:0] track_ready;
  logic [NUM_CHANNELS-1:0] data_ready;
  logic [NUM_CHANNELS-1:0] track_clr;
  logic [NUM_CHANNELS-1:0] data_clr;
  logic [MAX_CHANNELS-1:0] track_ready_all;
  logic [MAX_CHANNELS-1:0] data_ready_all;
  // Builds with fewer channels use only the low bits of the mask.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [MAX_CHANNELS-1:0] clr_mask;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                    ready_write;
  logic [            31:0] ready_rdata;

  assign track_ready_all = MAX_CHANNELS'(track_ready);
  assign data_ready_all  = MAX_CHANNELS'(data_ready);

  assign ready_write     = answer_now && req_ready && regs.we;
  assign clr_mask        = req_global[2] ? {regs.wdata, BITMAP_W'(0)} : MAX_CHANNELS'(regs.wdata);
  assign track_clr       = (ready_write && !req_global[3]) ? clr_mask[NUM_CHANNELS-1:0] : '0;
  assign data_clr        = (ready_write && req_global[3]) ? clr_mask[NUM_CHANNELS-1:0] : '0;

  always_comb begin
    case (req_global[3:2])
      2'd0:    ready_rdata = track_ready_all[BITMAP_W-1:0];
      2'd1:    ready_rdata = track_ready_all[2*BITMAP_W-1:BITMAP_W];
      2'd2:    ready_rdata = data_ready_all[BITMAP_W-1:0];
      default: ready_rdata = data_ready_all[2*BITMAP_W-1:BITMAP_W];
    endcase
  end

  // ---------------------------------------------------------------------------
  // Tracking stream
  // ---------------------------------------------------------------------------
  logic [TRACK_REC_W-1:0] track_record;
  logic [TRACK_REC_W-1:0] loop_record;
  logic                   track_write;
  logic                   loop_grant;

  assign track_write = dump.ch_valid && dump.track_valid;

  wb_dump_stream #(
      .NUM_CHANNELS(NUM_CHANNELS),
      .RECORD_W    (TRACK_REC_W)
  ) u_track (
      .clk        (clk),
      .rst_n      (rst_n),
      .wr_valid   (track_write),
      .wr_ch      (dump.ch),
      .wr_record  ({dump.track_vals, dump.track_hdr}),
      .rd_req     (read_record && req_track),
      .rd_ch      (req_ch),
      .rd_first   (req_word == '0),
      .rd_grant   (track_grant),
      .rd_record  (track_record),
      .loop_req   (loop.req),
      .loop_ch    (loop.ch),
      .loop_grant (loop_grant),
      .loop_record(loop_record),
      .ready_clr  (track_clr),
      .ready      (track_ready)
  );

  // ---------------------------------------------------------------------------
  // Data stream
  // ---------------------------------------------------------------------------
  logic [DATA_REC_W-1:0] data_record;
  logic                  data_write;

  if (HAS_DATA) begin : g_data
    // The loop assist reads tracking records only.
    /* verilator lint_off UNUSEDSIGNAL */
    logic                  unused_grant;
    logic [DATA_REC_W-1:0] unused_record;
    /* verilator lint_on UNUSEDSIGNAL */

    assign data_write = dump.ch_valid && dump.data_valid;

    wb_dump_stream #(
        .NUM_CHANNELS(NUM_CHANNELS),
        .RECORD_W    (DATA_REC_W)
    ) u_data (
        .clk        (clk),
        .rst_n      (rst_n),
        .wr_valid   (data_write),
        .wr_ch      (dump.ch),
        .wr_record  ({dump.data_vals, dump.data_hdr}),
        .rd_req     (read_record && req_data),
        .rd_ch      (req_ch),
        .rd_first   (req_word == '0),
        .rd_grant   (data_grant),
        .rd_record  (data_record),
        .loop_req   (1'b0),
        .loop_ch    ('0),
        .loop_grant (unused_grant),
        .loop_record(unused_record),
        .ready_clr  (data_clr),
        .ready      (data_ready)
    );
  end else begin : g_no_data
    // The engine of a build without the data arm leaves these inputs idle.
    /* verilator lint_off UNUSEDSIGNAL */
    logic unused_data;
    /* verilator lint_on UNUSEDSIGNAL */

    assign unused_data = ^{dump.data_valid, dump.data_hdr, dump.data_vals, data_clr};
    assign data_write  = 1'b0;
    assign data_grant  = 1'b0;
    assign data_record = '0;
    assign data_ready  = '0;
  end

  // ---------------------------------------------------------------------------
  // Loop assist read
  // ---------------------------------------------------------------------------
  logic loop_rvalid_q;

  always_ff @(posedge clk) begin
    if (!rst_n) loop_rvalid_q <= 1'b0;
    else loop_rvalid_q <= loop_grant;
  end

  assign loop.gnt    = loop_grant;
  assign loop.rvalid = loop_rvalid_q;
  assign loop.rdata  = loop_record;

  // ---------------------------------------------------------------------------
  // Record words
  // ---------------------------------------------------------------------------
  logic [31:0] track_word;
  logic [31:0] data_word;

  always_comb begin
    dump_hdr_t header;

    header     = dump_hdr_t'(track_record[HDR_W-1:0]);
    track_word = '0;
    if (busy_word_q == WORD_W'(0)) track_word = 32'({header.offset, header.seq});
    if (busy_word_q == WORD_W'(1)) track_word = header.blk;
    for (int v = 0; v < TRACK_VALS; v++) begin
      if (busy_word_q == WORD_W'(HDR_WORDS + v)) begin
        track_word = {
          {(32 - ACC_W) {track_record[HDR_W+v*ACC_W+ACC_W-1]}}, track_record[HDR_W+v*ACC_W+:ACC_W]
        };
      end
    end
  end

  always_comb begin
    dump_hdr_t header;

    header    = dump_hdr_t'(data_record[HDR_W-1:0]);
    data_word = '0;
    if (busy_word_q == WORD_W'(0)) data_word = 32'({header.offset, header.seq});
    if (busy_word_q == WORD_W'(1)) data_word = header.blk;
    for (int v = 0; v < DATA_VALS; v++) begin
      if (busy_word_q == WORD_W'(HDR_WORDS + v)) begin
        data_word = {
          {(32 - ACC_W) {data_record[HDR_W+v*ACC_W+ACC_W-1]}}, data_record[HDR_W+v*ACC_W+:ACC_W]
        };
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Response
  // ---------------------------------------------------------------------------
  // Record writes are ignored with OKAY, as for every read-only register.
  always_comb begin
    regs.done  = busy_q || answer_now;
    regs.err   = 1'b0;
    regs.rdata = '0;
    if (busy_q) begin
      regs.rdata = (busy_stream_q == STREAM_DATA) ? data_word : track_word;
    end else if (answer_now) begin
      regs.err   = !(req_record || req_ready);
      regs.rdata = (req_ready && !regs.we) ? ready_rdata : '0;
    end
  end

  // ---------------------------------------------------------------------------
  // Result event
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) ev_result_q <= 1'b0;
    else ev_result_q <= track_write || data_write;
  end

  assign csr.ev_result = ev_result_q;

endmodule
