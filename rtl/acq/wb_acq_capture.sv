// =============================================================================
// wb_acq_capture.sv : snapshot capture and replay read
// =============================================================================
module wb_acq_capture
  import wb_pkg::*;
  import wb_acq_pkg::*;
#(
    parameter int NUM_BANDS = 2
) (
    input  logic                              clk,
    input  logic                              rst_n,
           wb_snap_if.acq                     snap,
    input  logic          [    NUM_BANDS-1:0] ev_gap,
    input  logic          [    NUM_BANDS-1:0] ev_overflow,
    input  logic                              start,
    input  logic                              abort,
    input  logic          [    NUM_BANDS-1:0] capture_bands,
    input  logic          [    BLK_IDX_W-1:0] start_blk,
    output logic                              capture_done,
    output logic                              capture_gap,
    output logic                              capture_overflow,
    output logic          [    NUM_BANDS-1:0] snap_complete,
    output logic                              snap_we,
    input  logic                              rd_en,
    input  band_e                             rd_band,
    input  logic          [   SNAP_BLK_W-1:0] rd_block,
    output sample_t       [BLOCK_SAMPLES-1:0] rd_data
);

  localparam logic [SNAP_BLK_W-1:0] LAST_BLOCK = SNAP_BLK_W'(SNAP_BLOCKS - 1);

  // ===========================================================================
  // Input stage
  // ===========================================================================
  // The stream and its events are registered together, so the 32-bit start
  // compare and the snapshot write decode begin at a register.
  logic                                       in_valid;
  logic    [BLK_IDX_W-1:0]                    in_blk;
  sample_t [NUM_BANDS-1:0][BLOCK_SAMPLES-1:0] in_data;
  logic    [NUM_BANDS-1:0]                    in_gap;
  logic    [NUM_BANDS-1:0]                    in_overflow;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_valid    <= 1'b0;
      in_gap      <= '0;
      in_overflow <= '0;
    end else begin
      in_valid    <= snap.valid;
      in_gap      <= ev_gap;
      in_overflow <= ev_overflow;
    end
  end

  always_ff @(posedge clk) begin
    in_blk  <= snap.blk;
    in_data <= snap.data;
  end

  // ===========================================================================
  // Capture control
  // ===========================================================================
  logic                  active;
  logic [ NUM_BANDS-1:0] bands;
  logic [SNAP_BLK_W-1:0] count;
  logic                  take;
  logic                  last;

  assign take = active && in_valid && ((count != '0) || (in_blk == start_blk));
  assign last = (count == LAST_BLOCK);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active           <= 1'b0;
      bands            <= '0;
      count            <= '0;
      snap_complete    <= '0;
      capture_done     <= 1'b0;
      capture_gap      <= 1'b0;
      capture_overflow <= 1'b0;
    end else begin
      capture_done     <= 1'b0;
      capture_gap      <= 1'b0;
      capture_overflow <= 1'b0;
      if (start) begin
        active        <= (capture_bands != '0);
        bands         <= capture_bands;
        count         <= '0;
        snap_complete <= snap_complete & ~capture_bands;
      end else if (abort) begin
        active <= 1'b0;
      end else if (active) begin
        if (|(in_gap & bands) || |(in_overflow & bands)) begin
          active           <= 1'b0;
          capture_gap      <= |(in_gap & bands);
          capture_overflow <= |(in_overflow & bands);
        end else if (take) begin
          count <= count + SNAP_BLK_W'(1);
          if (last) begin
            active        <= 1'b0;
            capture_done  <= 1'b1;
            snap_complete <= snap_complete | bands;
          end
        end
      end
    end
  end

  // ===========================================================================
  // Snapshot RAMs, two blocks per word
  // ===========================================================================
  // The even block waits in a register and is written with the odd one. The
  // last block of the snapshot is even and is written alone. Each band has a
  // row of macros of its own, and the rows are selected here rather than in
  // the RAM wrapper, so the replay read needs one select level in all.
  localparam int ROW_WORDS = 2048;
  localparam int ROWS = (SNAP_WORDS + ROW_WORDS - 1) / ROW_WORDS;
  localparam int ROW_ADDR_W = $clog2(ROW_WORDS);
  localparam int ROW_SEL_W = (ROWS > 1) ? $clog2(ROWS) : 1;

  logic [  NUM_BANDS-1:0][BLOCK_W-1:0]                even_q;
  logic                                               wr_en;
  logic [  NUM_BANDS-1:0][   ROWS-1:0][2*BLOCK_W-1:0] ram_rdata;
  logic [SNAP_ADDR_W-1:0]                             ram_addr;
  logic [  ROW_SEL_W-1:0]                             ram_row;
  logic [  ROW_SEL_W-1:0]                             rd_row;

  assign wr_en = take && (count[0] || last);
  assign snap_we = wr_en;
  assign ram_addr = wr_en ? SNAP_ADDR_W'(count >> 1) : SNAP_ADDR_W'(rd_block >> 1);
  assign ram_row = ROW_SEL_W'(ram_addr >> ROW_ADDR_W);
  assign rd_row = ROW_SEL_W'((rd_block >> 1) >> ROW_ADDR_W);

  always_ff @(posedge clk) begin
    if (take && !count[0]) even_q <= in_data;
  end

  for (genvar band = 0; band < NUM_BANDS; band++) begin : g_band
    logic [2*BLOCK_W-1:0] wdata;

    assign wdata = count[0] ? {in_data[band], even_q[band]} : {BLOCK_W'(0), in_data[band]};

    for (genvar row = 0; row < ROWS; row++) begin : g_row
      localparam int DEPTH = (row == ROWS - 1) ? SNAP_WORDS - row * ROW_WORDS : ROW_WORDS;

      wb_ram_sp #(
          .DEPTH(DEPTH),
          .WIDTH(2 * BLOCK_W),
          .MACRO("fakeram7_2048x39")
      ) u_snap (
          .clk  (clk),
          .en   (((wr_en && bands[band]) || (rd_en && !wr_en)) && (ram_row == ROW_SEL_W'(row))),
          .we   (wr_en),
          .addr ($clog2(DEPTH)'(ram_addr)),
          .wdata(wdata),
          .rdata(ram_rdata[band][row])
      );
    end
  end

  // ===========================================================================
  // Replay read
  // ===========================================================================
  // Band, row and half are decoded into one-hot registers at the read edge,
  // so the samples leave the macros through one AND-OR level, as read data
  // crossing to the mixer's block must.
  logic [NUM_BANDS-1:0]                band_hot;
  logic [NUM_BANDS-1:0][ROWS-1:0][1:0] half_hot_q;

  always_comb begin
    for (int band = 0; band < NUM_BANDS; band++) begin
      if (NUM_BANDS > 1 && rd_band == BAND_L5) band_hot[band] = (band == NUM_BANDS - 1);
      else band_hot[band] = (band == 0);
    end
  end

  always_ff @(posedge clk) begin
    for (int band = 0; band < NUM_BANDS; band++) begin
      for (int row = 0; row < ROWS; row++) begin
        half_hot_q[band][row][0] <= band_hot[band] && (rd_row == ROW_SEL_W'(row)) && !rd_block[0];
        half_hot_q[band][row][1] <= band_hot[band] && (rd_row == ROW_SEL_W'(row)) && rd_block[0];
      end
    end
  end

  always_comb begin
    rd_data = '0;
    for (int band = 0; band < NUM_BANDS; band++) begin
      for (int row = 0; row < ROWS; row++) begin
        rd_data = rd_data
                  | (ram_rdata[band][row][BLOCK_W-1:0] & {BLOCK_W{half_hot_q[band][row][0]}})
                  | (ram_rdata[band][row][2*BLOCK_W-1:BLOCK_W] & {BLOCK_W{half_hot_q[band][row][1]}});
      end
    end
  end

endmodule
