// =============================================================================
// wb_macro_models.sv : behavioral models of the ASAP7 SRAM macros
// =============================================================================
// Read data of a cycle without a read is undefined, so these models return X
// there to make a wrapper that relies on it fail in simulation.

// The wrappers instantiate each macro by its own name, so one body per macro
// kind is stamped out once per shape.
`define WB_SRAM_MODEL(NAME, WORDS, WIDTH)                              \
  module NAME (                                                         \
      output logic [        WIDTH-1:0] rd_out,                          \
      input  logic [$clog2(WORDS)-1:0] addr_in,                         \
      input  logic                     we_in,                           \
      input  logic [        WIDTH-1:0] wd_in,                           \
      input  logic                     clk,                             \
      input  logic                     ce_in                            \
  );                                                                    \
    logic [WIDTH-1:0] mem[WORDS];                                       \
                                                                        \
    always_ff @(posedge clk) begin                                      \
      if (ce_in && we_in) mem[addr_in] <= wd_in;                        \
      rd_out <= (ce_in && !we_in) ? mem[addr_in] : 'x;                  \
    end                                                                 \
  endmodule

`define WB_REGFILE_MODEL(NAME, WORDS, WIDTH)                           \
  module NAME (                                                         \
      input  logic                     wclk,                            \
      input  logic                     wen_in,                          \
      input  logic [$clog2(WORDS)-1:0] waddr_in,                        \
      input  logic [        WIDTH-1:0] wdata_in,                        \
      input  logic [        WIDTH-1:0] wmask_in,                        \
      input  logic                     rclk,                            \
      input  logic                     ren_in,                          \
      input  logic [$clog2(WORDS)-1:0] raddr_in,                        \
      output logic [        WIDTH-1:0] rdata_out                        \
  );                                                                    \
    logic [WIDTH-1:0] mem[WORDS];                                       \
                                                                        \
    always_ff @(posedge wclk) begin                                     \
      if (wen_in) begin                                                 \
        mem[waddr_in] <= (wdata_in & wmask_in)                          \
                       | (mem[waddr_in] & ~wmask_in);                   \
      end                                                               \
    end                                                                 \
                                                                        \
    always_ff @(posedge rclk) begin                                     \
      rdata_out <= ren_in ? mem[raddr_in] : 'x;                         \
    end                                                                 \
  endmodule

// =============================================================================
// Single-port SRAMs
// =============================================================================
`WB_SRAM_MODEL(fakeram7_64x256, 64, 256)
`WB_SRAM_MODEL(fakeram7_256x256, 256, 256)
`WB_SRAM_MODEL(fakeram7_2048x39, 2048, 39)
`WB_SRAM_MODEL(fakeram7_256x32, 256, 32)
`WB_SRAM_MODEL(fakeram7_256x34, 256, 34)
`WB_SRAM_MODEL(fakeram7_128x64, 128, 64)
`WB_SRAM_MODEL(fakeram7_64x21, 64, 21)
`WB_SRAM_MODEL(fakeram7_64x25, 64, 25)
`WB_SRAM_MODEL(fakeram7_64x28, 64, 28)

// =============================================================================
// Register files, one write and one read port
// =============================================================================
`WB_REGFILE_MODEL(fakeregfile_128x64, 128, 64)
`WB_REGFILE_MODEL(fakeregfile_64x64, 64, 64)
`WB_REGFILE_MODEL(fakeregfile_32x46, 32, 46)

`undef WB_SRAM_MODEL
`undef WB_REGFILE_MODEL
