// =============================================================================
// wb_ram_sp.sv : single-port RAM wrapper
// =============================================================================
`ifdef SYNTHESIS
`ifndef WB_RAM_MACROS
`define WB_RAM_MACROS
`endif
`endif

module wb_ram_sp #(
    parameter  int    DEPTH  = 64,
    parameter  int    WIDTH  = 32,
    // The behavioral model has no use for the macro name.
    /* verilator lint_off UNUSEDPARAM */
    parameter  string MACRO  = "fakeram7_64x256",
    /* verilator lint_on UNUSEDPARAM */
    localparam int    ADDR_W = $clog2(DEPTH)
) (
    input  logic              clk,
    input  logic              en,
    input  logic              we,
    input  logic [ADDR_W-1:0] addr,
    input  logic [ WIDTH-1:0] wdata,
    output logic [ WIDTH-1:0] rdata
);

`ifdef WB_RAM_MACROS

  // ---------------------------------------------------------------------------
  // Macro shapes
  // ---------------------------------------------------------------------------
  function automatic int macro_depth(string name);
    case (name)
      "fakeram7_64x256": return 64;
      "fakeram7_256x256": return 256;
      "fakeram7_2048x39": return 2048;
      "fakeram7_256x32": return 256;
      "fakeram7_256x34": return 256;
      "fakeram7_128x64": return 128;
      "fakeram7_64x21": return 64;
      "fakeram7_64x25": return 64;
      "fakeram7_64x28": return 64;
      "fakeregfile_128x64": return 128;
      "fakeregfile_64x64": return 64;
      "fakeregfile_32x46": return 32;
      default: return 0;
    endcase
  endfunction

  function automatic int macro_width(string name);
    case (name)
      "fakeram7_64x256": return 256;
      "fakeram7_256x256": return 256;
      "fakeram7_2048x39": return 39;
      "fakeram7_256x32": return 32;
      "fakeram7_256x34": return 34;
      "fakeram7_128x64": return 64;
      "fakeram7_64x21": return 21;
      "fakeram7_64x25": return 25;
      "fakeram7_64x28": return 28;
      "fakeregfile_128x64": return 64;
      "fakeregfile_64x64": return 64;
      "fakeregfile_32x46": return 46;
      default: return 0;
    endcase
  endfunction

  localparam int MACRO_DEPTH = macro_depth(MACRO);
  localparam int MACRO_WIDTH = macro_width(MACRO);
  localparam int MACRO_ADDR_W = $clog2(MACRO_DEPTH);
  localparam int ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam int COLS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam int ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
  localparam int PAD_W = COLS * MACRO_WIDTH;

  if (MACRO_DEPTH == 0) begin : g_bad_macro
    $error("wb_ram_sp: unknown macro %s", MACRO);
  end

  logic [MACRO_ADDR_W-1:0]            macro_addr;
  logic [       ROW_W-1:0]            row_sel;
  logic [       PAD_W-1:0]            wdata_pad;
  logic [        ROWS-1:0][PAD_W-1:0] rdata_rows;

  // ---------------------------------------------------------------------------
  // Address split
  // ---------------------------------------------------------------------------
  if (ROWS > 1) begin : g_rows
    assign macro_addr = addr[MACRO_ADDR_W-1:0];
    assign row_sel    = ROW_W'(addr[ADDR_W-1:MACRO_ADDR_W]);
  end else begin : g_one_row
    assign macro_addr = MACRO_ADDR_W'(addr);
    assign row_sel    = '0;
  end

  assign wdata_pad = PAD_W'(wdata);

  // ---------------------------------------------------------------------------
  // Macro array
  // ---------------------------------------------------------------------------
  for (genvar row = 0; row < ROWS; row++) begin : g_row
    logic tile_en;

    assign tile_en = en && (row_sel == ROW_W'(row));

    for (genvar col = 0; col < COLS; col++) begin : g_col
      if (MACRO == "fakeram7_64x256") begin : g_64x256
        fakeram7_64x256 u_macro (
            .clk    (clk),
            .ce_in  (tile_en),
            .we_in  (we),
            .addr_in(macro_addr),
            .wd_in  (wdata_pad[col*MACRO_WIDTH+:MACRO_WIDTH]),
            .rd_out (rdata_rows[row][col*MACRO_WIDTH+:MACRO_WIDTH])
        );
      end else if (MACRO == "fakeram7_256x256") begin : g_256x256
        fakeram7_256x256 u_macro (
            .clk    (clk),
            .ce_in  (tile_en),
            .we_in  (we),
            .addr_in(macro_addr),
            .wd_in  (wdata_pad[col*MACRO_WIDTH+:MACRO_WIDTH]),
            .rd_out (rdata_rows[row][col*MACRO_WIDTH+:MACRO_WIDTH])
        );
      end else if (MACRO == "fakeram7_2048x39") begin : g_2048x39
        fakeram7_2048x39 u_macro (
            .clk    (clk),
            .ce_in  (tile_en),
            .we_in  (we),
            .addr_in(macro_addr),
            .wd_in  (wdata_pad[col*MACRO_WIDTH+:MACRO_WIDTH]),
            .rd_out (rdata_rows[row][col*MACRO_WIDTH+:MACRO_WIDTH])
        );
      end else if (MACRO == "fakeram7_256x32") begin : g_256x32
        fakeram7_256x32 u_macro (
            .clk    (clk),
            .ce_in  (tile_en),
            .we_in  (we),
            .addr_in(macro_addr),
            .wd_in  (wdata_pad[col*MACRO_WIDTH+:MACRO_WIDTH]),
            .rd_out (rdata_rows[row][col*MACRO_WIDTH+:MACRO_WIDTH])
        );
      end else if (MACRO == "fakeram7_256x34") begin : g_256x34
        fakeram7_256x34 u_macro (
            .clk    (clk),
            .ce_in  (tile_en),
            .we_in  (we),
            .addr_in(macro_addr),
            .wd_in  (wdata_pad[col*MACRO_WIDTH+:MACRO_WIDTH]),
            .rd_out (rdata_rows[row][col*MACRO_WIDTH+:MACRO_WIDTH])
        );
      end else if (MACRO == "fakeram7_128x64") begin : g_128x64
        fakeram7_128x64 u_macro (
            .clk    (clk),
            .ce_in  (tile_en),
            .we_in  (we),
            .addr_in(macro_addr),
            .wd_in  (wdata_pad[col*MACRO_WIDTH+:MACRO_WIDTH]),
            .rd_out (rdata_rows[row][col*MACRO_WIDTH+:MACRO_WIDTH])
        );
      end else if (MACRO == "fakeram7_64x21") begin : g_64x21
        fakeram7_64x21 u_macro (
            .clk    (clk),
            .ce_in  (tile_en),
            .we_in  (we),
            .addr_in(macro_addr),
            .wd_in  (wdata_pad[col*MACRO_WIDTH+:MACRO_WIDTH]),
            .rd_out (rdata_rows[row][col*MACRO_WIDTH+:MACRO_WIDTH])
        );
      end else if (MACRO == "fakeram7_64x25") begin : g_64x25
        fakeram7_64x25 u_macro (
            .clk    (clk),
            .ce_in  (tile_en),
            .we_in  (we),
            .addr_in(macro_addr),
            .wd_in  (wdata_pad[col*MACRO_WIDTH+:MACRO_WIDTH]),
            .rd_out (rdata_rows[row][col*MACRO_WIDTH+:MACRO_WIDTH])
        );
      end else if (MACRO == "fakeram7_64x28") begin : g_64x28
        fakeram7_64x28 u_macro (
            .clk    (clk),
            .ce_in  (tile_en),
            .we_in  (we),
            .addr_in(macro_addr),
            .wd_in  (wdata_pad[col*MACRO_WIDTH+:MACRO_WIDTH]),
            .rd_out (rdata_rows[row][col*MACRO_WIDTH+:MACRO_WIDTH])
        );
      end else if (MACRO == "fakeregfile_128x64") begin : g_128x64
        fakeregfile_128x64 u_macro (
            .wclk     (clk),
            .wen_in   (tile_en && we),
            .waddr_in (macro_addr),
            .wdata_in (wdata_pad[col*MACRO_WIDTH+:MACRO_WIDTH]),
            .wmask_in ('1),
            .rclk     (clk),
            .ren_in   (tile_en && !we),
            .raddr_in (macro_addr),
            .rdata_out(rdata_rows[row][col*MACRO_WIDTH+:MACRO_WIDTH])
        );
      end else if (MACRO == "fakeregfile_64x64") begin : g_64x64
        fakeregfile_64x64 u_macro (
            .wclk     (clk),
            .wen_in   (tile_en && we),
            .waddr_in (macro_addr),
            .wdata_in (wdata_pad[col*MACRO_WIDTH+:MACRO_WIDTH]),
            .wmask_in ('1),
            .rclk     (clk),
            .ren_in   (tile_en && !we),
            .raddr_in (macro_addr),
            .rdata_out(rdata_rows[row][col*MACRO_WIDTH+:MACRO_WIDTH])
        );
      end else if (MACRO == "fakeregfile_32x46") begin : g_32x46
        fakeregfile_32x46 u_macro (
            .wclk     (clk),
            .wen_in   (tile_en && we),
            .waddr_in (macro_addr),
            .wdata_in (wdata_pad[col*MACRO_WIDTH+:MACRO_WIDTH]),
            .wmask_in ('1),
            .rclk     (clk),
            .ren_in   (tile_en && !we),
            .raddr_in (macro_addr),
            .rdata_out(rdata_rows[row][col*MACRO_WIDTH+:MACRO_WIDTH])
        );
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Read data select
  // ---------------------------------------------------------------------------
  // The select only steers data of the previous read, so it needs no reset.
  // It is kept one-hot, so the read data leaves the macros through one AND-OR
  // level, as the read data side of a block boundary allows.
  if (ROWS > 1) begin : g_select
    logic [ ROWS-1:0] row_hot_q;
    logic [PAD_W-1:0] rdata_sel;

    always_ff @(posedge clk) begin
      if (en) begin
        for (int row = 0; row < ROWS; row++) begin
          row_hot_q[row] <= (row_sel == ROW_W'(row));
        end
      end
    end

    always_comb begin
      rdata_sel = '0;
      for (int row = 0; row < ROWS; row++) begin
        rdata_sel = rdata_sel | (rdata_rows[row] & {PAD_W{row_hot_q[row]}});
      end
    end

    assign rdata = rdata_sel[WIDTH-1:0];
  end else begin : g_single
    assign rdata = rdata_rows[0][WIDTH-1:0];
  end

`else

  // ---------------------------------------------------------------------------
  // Simulation model
  // ---------------------------------------------------------------------------
  logic [WIDTH-1:0] mem[DEPTH];

  always_ff @(posedge clk) begin
    if (en) begin
      if (we) mem[addr] <= wdata;
      else rdata <= mem[addr];
    end
  end

`endif

endmodule
