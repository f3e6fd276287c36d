// =============================================================================
// wb_dump_stream.sv : double-buffered records of one dump stream
// =============================================================================
module wb_dump_stream
  import wb_pkg::*;
#(
    parameter int NUM_CHANNELS = 64,
    parameter int RECORD_W     = 99
) (
    input logic clk,
    input logic rst_n,

    // records from the dump input register
    input logic                wr_valid,
    input logic [    CH_W-1:0] wr_ch,
    input logic [RECORD_W-1:0] wr_record,

    // host read from the request register
    input  logic                          rd_req,
    input  logic [CH_W-1:0]               rd_ch,
    input  logic                          rd_first,
    output logic                          rd_grant,
    output logic                          rd_half,
    output logic [     1:0][RECORD_W-1:0] half_record,

    // loop assist read
    input  logic                loop_req,
    input  logic [    CH_W-1:0] loop_ch,
    output logic                loop_grant,
    output logic [RECORD_W-1:0] loop_record,

    // ready flags
    input  logic [NUM_CHANNELS-1:0] ready_clr,
    output logic [NUM_CHANNELS-1:0] ready_next
);

  localparam int HALVES = 2;
  localparam int RAM_DEPTH = MAX_CHANNELS;

  logic [NUM_CHANNELS-1:0]               visible_q;
  logic [NUM_CHANNELS-1:0]               ready_q;
  logic [MAX_CHANNELS-1:0]               visible_all;

  logic                                  latch_valid_q;
  logic [        CH_W-1:0]               latch_ch_q;
  logic                                  latch_half_q;
  logic                                  loop_half_q;
  logic [NUM_CHANNELS-1:0]               ready_d;

  logic                                  wr_half;
  logic                                  loop_half;
  logic                                  rd_collide;

  logic [      HALVES-1:0]               ram_we;
  logic [      HALVES-1:0]               ram_rd_host;
  logic [      HALVES-1:0]               ram_rd_loop;
  logic [      HALVES-1:0]               ram_re;
  logic [      HALVES-1:0][    CH_W-1:0] ram_rd_addr;
  logic [      HALVES-1:0][RECORD_W-1:0] ram_rdata;

  assign visible_all = MAX_CHANNELS'(visible_q);

  // ---------------------------------------------------------------------------
  // Half selection
  // ---------------------------------------------------------------------------
  // A record always goes to the hidden half. A read of word 0 takes the half
  // visible now and latches it, and later words of the same channel reuse it.
  assign wr_half = !visible_all[wr_ch];
  assign loop_half = visible_all[loop_ch];

  always_comb begin
    if (!rd_first && latch_valid_q && (latch_ch_q == rd_ch)) rd_half = latch_half_q;
    else rd_half = visible_all[rd_ch];
  end

  // ---------------------------------------------------------------------------
  // Read slots
  // ---------------------------------------------------------------------------
  // Writes have their own port and never wait. A later word of a latched
  // record can fall on the row being written, and the macro leaves such a
  // read undefined, so it is not granted and the results unit answers it
  // from the record being written. The write and the host read both come
  // from registers of the results unit, so the loop assist's grant sees only
  // its own request beside them.
  assign rd_collide = wr_valid && (wr_ch == rd_ch) && (rd_half != visible_all[rd_ch]);
  assign rd_grant   = rd_req && !rd_collide;

  // The host goes first. Its read holds the slot for one cycle and never in
  // two cycles running, so the loop assist waits one cycle at most.
  assign loop_grant = loop_req && !(rd_grant && (rd_half == loop_half));

  // ---------------------------------------------------------------------------
  // One RAM per half
  // ---------------------------------------------------------------------------
  for (genvar half = 0; half < HALVES; half++) begin : g_half
    assign ram_we[half]      = wr_valid && (wr_half == 1'(half));
    assign ram_rd_host[half] = rd_grant && (rd_half == 1'(half));
    assign ram_rd_loop[half] = loop_grant && (loop_half == 1'(half));
    assign ram_re[half]      = ram_rd_host[half] || ram_rd_loop[half];
    assign ram_rd_addr[half] = ram_rd_host[half] ? rd_ch : loop_ch;

    wb_ram_1r1w #(
        .DEPTH(RAM_DEPTH),
        .WIDTH(RECORD_W),
        .MACRO("fakeregfile_64x64")
    ) u_ram (
        .clk    (clk),
        .wr_en  (ram_we[half]),
        .wr_addr(wr_ch),
        .wr_data(wr_record),
        .rd_en  (ram_re[half]),
        .rd_addr(ram_rd_addr[half]),
        .rd_data(ram_rdata[half])
    );
  end

  assign half_record = ram_rdata;
  assign loop_record = ram_rdata[loop_half_q];

  // ---------------------------------------------------------------------------
  // Visible half and ready flags
  // ---------------------------------------------------------------------------
  // The flip and the ready flag take effect at the edge that writes the
  // record, so a read in the next cycle already finds the new row. A new
  // record wins over a host clear in the same cycle. Ready reads take the
  // next state, since they are answered one edge later.
  for (genvar ch = 0; ch < NUM_CHANNELS; ch++) begin : g_channel
    logic hit;

    assign hit = wr_valid && (wr_ch == CH_W'(ch));
    assign ready_d[ch] = hit || (ready_q[ch] && !ready_clr[ch]);

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        visible_q[ch] <= 1'b0;
        ready_q[ch]   <= 1'b0;
      end else begin
        ready_q[ch] <= ready_d[ch];
        if (hit) visible_q[ch] <= !visible_q[ch];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // First-word latch and loop half
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      latch_valid_q <= 1'b0;
      latch_ch_q    <= '0;
      latch_half_q  <= 1'b0;
    end else if (rd_grant && rd_first) begin
      latch_valid_q <= 1'b1;
      latch_ch_q    <= rd_ch;
      latch_half_q  <= rd_half;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) loop_half_q <= 1'b0;
    else if (loop_grant) loop_half_q <= loop_half;
  end

  assign ready_next = ready_d;

endmodule
