// =============================================================================
// wb_ram_1r1w.sv : one-read one-write RAM wrapper
// =============================================================================
`ifdef SYNTHESIS
`ifndef WB_RAM_MACROS
`define WB_RAM_MACROS
`endif
`endif

module wb_ram_1r1w #(
    parameter  int    DEPTH  = 128,
    parameter  int    WIDTH  = 64,
    // A macro shape, or "flops" for a small store that costs less placed area
    // as flip-flops than as a macro with its halo. The behavioral model has no
    // use for it.
    /* verilator lint_off UNUSEDPARAM */
    parameter  string MACRO  = "fakeregfile_128x64",
    /* verilator lint_on UNUSEDPARAM */
    localparam int    ADDR_W = $clog2(DEPTH)
) (
    input  logic              clk,
    input  logic              wr_en,
    input  logic [ADDR_W-1:0] wr_addr,
    input  logic [ WIDTH-1:0] wr_data,
    input  logic              rd_en,
    input  logic [ADDR_W-1:0] rd_addr,
    output logic [ WIDTH-1:0] rd_data
);

`ifdef WB_RAM_MACROS
  // ---------------------------------------------------------------------------
  // Macro shapes
  // ---------------------------------------------------------------------------
  function automatic int macro_depth(string name);
    case (name)
      "fakeregfile_128x64": return 128;
      "fakeregfile_64x64": return 64;
      "fakeregfile_32x46": return 32;
      default: return 0;
    endcase
  endfunction

  function automatic int macro_width(string name);
    case (name)
      "fakeregfile_128x64": return 64;
      "fakeregfile_64x64": return 64;
      "fakeregfile_32x46": return 46;
      default: return 0;
    endcase
  endfunction

  localparam bit FLOPS = (MACRO == "flops");
`else
  localparam bit FLOPS = 1'b1;
`endif

  if (FLOPS) begin : g_flops

    // -------------------------------------------------------------------------
    // Flip-flop array, also the simulation model of the macros
    // -------------------------------------------------------------------------
    logic [WIDTH-1:0] mem[DEPTH];

    always_ff @(posedge clk) begin
      if (wr_en) mem[wr_addr] <= wr_data;
    end

    always_ff @(posedge clk) begin
      if (rd_en) rd_data <= mem[rd_addr];
    end

  end else begin : g_macros
`ifdef WB_RAM_MACROS

    localparam int MACRO_DEPTH = macro_depth(MACRO);
    localparam int MACRO_WIDTH = macro_width(MACRO);
    localparam int MACRO_ADDR_W = $clog2(MACRO_DEPTH);
    localparam int ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
    localparam int COLS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
    localparam int ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
    localparam int PAD_W = COLS * MACRO_WIDTH;

    if (MACRO_DEPTH == 0) begin : g_bad_macro
      $error("wb_ram_1r1w: unknown macro %s", MACRO);
    end

    logic [MACRO_ADDR_W-1:0]            macro_wr_addr;
    logic [MACRO_ADDR_W-1:0]            macro_rd_addr;
    logic [       ROW_W-1:0]            wr_row_sel;
    logic [       ROW_W-1:0]            rd_row_sel;
    logic [       ROW_W-1:0]            rd_row_sel_q;
    logic [       PAD_W-1:0]            wr_data_pad;
    logic [        ROWS-1:0][PAD_W-1:0] rd_data_rows;

    // -------------------------------------------------------------------------
    // Address split
    // -------------------------------------------------------------------------
    if (ROWS > 1) begin : g_rows
      assign macro_wr_addr = wr_addr[MACRO_ADDR_W-1:0];
      assign macro_rd_addr = rd_addr[MACRO_ADDR_W-1:0];
      assign wr_row_sel    = ROW_W'(wr_addr[ADDR_W-1:MACRO_ADDR_W]);
      assign rd_row_sel    = ROW_W'(rd_addr[ADDR_W-1:MACRO_ADDR_W]);
    end else begin : g_one_row
      assign macro_wr_addr = MACRO_ADDR_W'(wr_addr);
      assign macro_rd_addr = MACRO_ADDR_W'(rd_addr);
      assign wr_row_sel    = '0;
      assign rd_row_sel    = '0;
    end

    assign wr_data_pad = PAD_W'(wr_data);

    // -------------------------------------------------------------------------
    // Macro array
    // -------------------------------------------------------------------------
    for (genvar row = 0; row < ROWS; row++) begin : g_row
      logic tile_wr_en;
      logic tile_rd_en;

      assign tile_wr_en = wr_en && (wr_row_sel == ROW_W'(row));
      assign tile_rd_en = rd_en && (rd_row_sel == ROW_W'(row));

      for (genvar col = 0; col < COLS; col++) begin : g_col
        if (MACRO == "fakeregfile_128x64") begin : g_128x64
          fakeregfile_128x64 u_macro (
              .wclk     (clk),
              .wen_in   (tile_wr_en),
              .waddr_in (macro_wr_addr),
              .wdata_in (wr_data_pad[col*MACRO_WIDTH+:MACRO_WIDTH]),
              .wmask_in ('1),
              .rclk     (clk),
              .ren_in   (tile_rd_en),
              .raddr_in (macro_rd_addr),
              .rdata_out(rd_data_rows[row][col*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end else if (MACRO == "fakeregfile_64x64") begin : g_64x64
          fakeregfile_64x64 u_macro (
              .wclk     (clk),
              .wen_in   (tile_wr_en),
              .waddr_in (macro_wr_addr),
              .wdata_in (wr_data_pad[col*MACRO_WIDTH+:MACRO_WIDTH]),
              .wmask_in ('1),
              .rclk     (clk),
              .ren_in   (tile_rd_en),
              .raddr_in (macro_rd_addr),
              .rdata_out(rd_data_rows[row][col*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end else if (MACRO == "fakeregfile_32x46") begin : g_32x46
          fakeregfile_32x46 u_macro (
              .wclk     (clk),
              .wen_in   (tile_wr_en),
              .waddr_in (macro_wr_addr),
              .wdata_in (wr_data_pad[col*MACRO_WIDTH+:MACRO_WIDTH]),
              .wmask_in ('1),
              .rclk     (clk),
              .ren_in   (tile_rd_en),
              .raddr_in (macro_rd_addr),
              .rdata_out(rd_data_rows[row][col*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end
      end
    end

    // -------------------------------------------------------------------------
    // Read data select
    // -------------------------------------------------------------------------
    // The select only steers data of the previous read, so it needs no reset.
    always_ff @(posedge clk) begin
      if (rd_en) rd_row_sel_q <= rd_row_sel;
    end

    assign rd_data = rd_data_rows[rd_row_sel_q][WIDTH-1:0];

`endif
  end

endmodule
