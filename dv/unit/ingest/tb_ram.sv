// =============================================================================
// tb_ram.sv : RAM wrapper macro tiling testbench
// =============================================================================
`timescale 1ps / 1ps

module tb_ram;

  localparam int OPS = 20000;

  logic         clk = 1'b0;
  logic         en;
  logic         we;
  logic [ 12:0] addr;
  logic [ 12:0] rd_addr;
  logic [127:0] wdata;
  logic [ 31:0] rdata_deep;
  logic [ 99:0] rdata_wide;
  logic [ 69:0] rdata_regfile;
  logic [ 45:0] rdata_1r1w;

  always #500 clk = !clk;

  // ---------------------------------------------------------------------------
  // Wrappers under test
  // ---------------------------------------------------------------------------
  wb_ram_sp #(
      .DEPTH(4608),
      .WIDTH(32),
      .MACRO("fakeram7_2048x39")
  ) u_deep (
      .clk  (clk),
      .en   (en),
      .we   (we),
      .addr (addr),
      .wdata(wdata[31:0]),
      .rdata(rdata_deep)
  );

  wb_ram_sp #(
      .DEPTH(16),
      .WIDTH(100),
      .MACRO("fakeram7_64x28")
  ) u_wide (
      .clk  (clk),
      .en   (en),
      .we   (we),
      .addr (addr[3:0]),
      .wdata(wdata[99:0]),
      .rdata(rdata_wide)
  );

  wb_ram_sp #(
      .DEPTH(64),
      .WIDTH(70),
      .MACRO("fakeregfile_64x64")
  ) u_regfile (
      .clk  (clk),
      .en   (en),
      .we   (we),
      .addr (addr[5:0]),
      .wdata(wdata[69:0]),
      .rdata(rdata_regfile)
  );

  wb_ram_1r1w #(
      .DEPTH(100),
      .WIDTH(46),
      .MACRO("fakeregfile_32x46")
  ) u_1r1w (
      .clk    (clk),
      .wr_en  (en && we),
      .wr_addr(addr[6:0]),
      .wr_data(wdata[45:0]),
      .rd_en  (en && !we),
      .rd_addr(rd_addr[6:0]),
      .rd_data(rdata_1r1w)
  );

  // ---------------------------------------------------------------------------
  // Reference contents
  // ---------------------------------------------------------------------------
  logic [31:0] ref_deep   [int];
  logic [99:0] ref_wide   [int];
  logic [69:0] ref_regfile[int];
  logic [45:0] ref_1r1w   [int];

  initial begin
    int errors;
    int checks;
    bit was_read;
    int last_addr;
    int last_rd_addr;
    en = 1'b0;
    we = 1'b0;
    addr = '0;
    rd_addr = '0;
    wdata = '0;
    errors = 0;
    checks = 0;
    was_read = 1'b0;

    // The check runs after the next access is applied, so read data that
    // follows the current address instead of the registered one is caught.
    for (int op = 0; op < OPS; op++) begin
      @(negedge clk);
      en      = ($urandom_range(0, 7) != 0);
      we      = (op < 2000) || ($urandom_range(0, 2) == 0);
      addr    = 13'($urandom_range(0, 4607));
      rd_addr = 13'($urandom_range(0, 99));
      wdata   = {$urandom, $urandom, $urandom, $urandom};
      #1;
      if (was_read) begin
        if (ref_deep.exists(last_addr)) begin
          checks++;
          if (rdata_deep != ref_deep[last_addr]) errors++;
        end
        if (ref_wide.exists(last_addr % 16) && rdata_wide != ref_wide[last_addr%16]) errors++;
        if (ref_regfile.exists(last_addr % 64) && rdata_regfile != ref_regfile[last_addr%64])
          errors++;
        if (ref_1r1w.exists(last_rd_addr) && rdata_1r1w != ref_1r1w[last_rd_addr]) errors++;
      end
      was_read     = en && !we;
      last_addr    = addr;
      last_rd_addr = rd_addr;
      if (en && we) begin
        ref_deep[addr] = wdata[31:0];
        ref_wide[addr%16] = wdata[99:0];
        ref_regfile[addr%64] = wdata[69:0];
        if (addr[6:0] < 100) ref_1r1w[int'(addr[6:0])] = wdata[45:0];
      end
    end

    if (errors == 0 && checks > 1000) $display("PASS ram_tiling");
    else begin
      $display("FAIL ram_tiling (%0d errors, %0d checks)", errors, checks);
      $fatal(1, "ram_tiling");
    end
    $finish;
  end

endmodule
