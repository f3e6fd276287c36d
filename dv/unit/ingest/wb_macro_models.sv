// =============================================================================
// wb_macro_models.sv : behavioral models of the ASAP7 SRAM macros
// =============================================================================
// Read data of a cycle without a read is undefined, so these models return X
// there to make a wrapper that relies on it fail in simulation.

module fakeram7_64x256 (
    output logic [255:0] rd_out,
    input  logic [  5:0] addr_in,
    input  logic         we_in,
    input  logic [255:0] wd_in,
    input  logic         clk,
    input  logic         ce_in
);
  logic [255:0] mem[64];

  always_ff @(posedge clk) begin
    if (ce_in && we_in) mem[addr_in] <= wd_in;
    rd_out <= (ce_in && !we_in) ? mem[addr_in] : 'x;
  end
endmodule

module fakeram7_256x256 (
    output logic [255:0] rd_out,
    input  logic [  7:0] addr_in,
    input  logic         we_in,
    input  logic [255:0] wd_in,
    input  logic         clk,
    input  logic         ce_in
);
  logic [255:0] mem[256];

  always_ff @(posedge clk) begin
    if (ce_in && we_in) mem[addr_in] <= wd_in;
    rd_out <= (ce_in && !we_in) ? mem[addr_in] : 'x;
  end
endmodule

module fakeram7_2048x39 (
    output logic [38:0] rd_out,
    input  logic [10:0] addr_in,
    input  logic        we_in,
    input  logic [38:0] wd_in,
    input  logic        clk,
    input  logic        ce_in
);
  logic [38:0] mem[2048];

  always_ff @(posedge clk) begin
    if (ce_in && we_in) mem[addr_in] <= wd_in;
    rd_out <= (ce_in && !we_in) ? mem[addr_in] : 'x;
  end
endmodule

module fakeram7_256x32 (
    output logic [31:0] rd_out,
    input  logic [ 7:0] addr_in,
    input  logic        we_in,
    input  logic [31:0] wd_in,
    input  logic        clk,
    input  logic        ce_in
);
  logic [31:0] mem[256];

  always_ff @(posedge clk) begin
    if (ce_in && we_in) mem[addr_in] <= wd_in;
    rd_out <= (ce_in && !we_in) ? mem[addr_in] : 'x;
  end
endmodule

module fakeram7_256x34 (
    output logic [33:0] rd_out,
    input  logic [ 7:0] addr_in,
    input  logic        we_in,
    input  logic [33:0] wd_in,
    input  logic        clk,
    input  logic        ce_in
);
  logic [33:0] mem[256];

  always_ff @(posedge clk) begin
    if (ce_in && we_in) mem[addr_in] <= wd_in;
    rd_out <= (ce_in && !we_in) ? mem[addr_in] : 'x;
  end
endmodule

module fakeram7_128x64 (
    output logic [63:0] rd_out,
    input  logic [ 6:0] addr_in,
    input  logic        we_in,
    input  logic [63:0] wd_in,
    input  logic        clk,
    input  logic        ce_in
);
  logic [63:0] mem[128];

  always_ff @(posedge clk) begin
    if (ce_in && we_in) mem[addr_in] <= wd_in;
    rd_out <= (ce_in && !we_in) ? mem[addr_in] : 'x;
  end
endmodule

module fakeram7_64x21 (
    output logic [20:0] rd_out,
    input  logic [ 5:0] addr_in,
    input  logic        we_in,
    input  logic [20:0] wd_in,
    input  logic        clk,
    input  logic        ce_in
);
  logic [20:0] mem[64];

  always_ff @(posedge clk) begin
    if (ce_in && we_in) mem[addr_in] <= wd_in;
    rd_out <= (ce_in && !we_in) ? mem[addr_in] : 'x;
  end
endmodule

module fakeram7_64x25 (
    output logic [24:0] rd_out,
    input  logic [ 5:0] addr_in,
    input  logic        we_in,
    input  logic [24:0] wd_in,
    input  logic        clk,
    input  logic        ce_in
);
  logic [24:0] mem[64];

  always_ff @(posedge clk) begin
    if (ce_in && we_in) mem[addr_in] <= wd_in;
    rd_out <= (ce_in && !we_in) ? mem[addr_in] : 'x;
  end
endmodule

module fakeram7_64x28 (
    output logic [27:0] rd_out,
    input  logic [ 5:0] addr_in,
    input  logic        we_in,
    input  logic [27:0] wd_in,
    input  logic        clk,
    input  logic        ce_in
);
  logic [27:0] mem[64];

  always_ff @(posedge clk) begin
    if (ce_in && we_in) mem[addr_in] <= wd_in;
    rd_out <= (ce_in && !we_in) ? mem[addr_in] : 'x;
  end
endmodule

module fakeregfile_128x64 (
    input  logic        wclk,
    input  logic        wen_in,
    input  logic [ 6:0] waddr_in,
    input  logic [63:0] wdata_in,
    input  logic [63:0] wmask_in,
    input  logic        rclk,
    input  logic        ren_in,
    input  logic [ 6:0] raddr_in,
    output logic [63:0] rdata_out
);
  logic [63:0] mem[128];

  always_ff @(posedge wclk) begin
    if (wen_in) mem[waddr_in] <= (wdata_in & wmask_in) | (mem[waddr_in] & ~wmask_in);
  end

  always_ff @(posedge rclk) begin
    rdata_out <= ren_in ? mem[raddr_in] : 'x;
  end
endmodule

module fakeregfile_64x64 (
    input  logic        wclk,
    input  logic        wen_in,
    input  logic [ 5:0] waddr_in,
    input  logic [63:0] wdata_in,
    input  logic [63:0] wmask_in,
    input  logic        rclk,
    input  logic        ren_in,
    input  logic [ 5:0] raddr_in,
    output logic [63:0] rdata_out
);
  logic [63:0] mem[64];

  always_ff @(posedge wclk) begin
    if (wen_in) mem[waddr_in] <= (wdata_in & wmask_in) | (mem[waddr_in] & ~wmask_in);
  end

  always_ff @(posedge rclk) begin
    rdata_out <= ren_in ? mem[raddr_in] : 'x;
  end
endmodule

module fakeregfile_32x46 (
    input  logic        wclk,
    input  logic        wen_in,
    input  logic [ 4:0] waddr_in,
    input  logic [45:0] wdata_in,
    input  logic [45:0] wmask_in,
    input  logic        rclk,
    input  logic        ren_in,
    input  logic [ 4:0] raddr_in,
    output logic [45:0] rdata_out
);
  logic [45:0] mem[32];

  always_ff @(posedge wclk) begin
    if (wen_in) mem[waddr_in] <= (wdata_in & wmask_in) | (mem[waddr_in] & ~wmask_in);
  end

  always_ff @(posedge rclk) begin
    rdata_out <= ren_in ? mem[raddr_in] : 'x;
  end
endmodule
