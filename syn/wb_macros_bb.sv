// =============================================================================
// wb_macros_bb.sv : ASAP7 SRAM macro blackboxes for elaboration
// =============================================================================

// The wrappers instantiate each macro by its own name, so one port list per
// macro kind is stamped out once per shape.
`define WB_SRAM_BLACKBOX(NAME, WORDS, WIDTH)                           \
  (* blackbox *)                                                        \
  module NAME (                                                         \
      output logic [        WIDTH-1:0] rd_out,                          \
      input  logic [$clog2(WORDS)-1:0] addr_in,                         \
      input  logic                     we_in,                           \
      input  logic [        WIDTH-1:0] wd_in,                           \
      input  logic                     clk,                             \
      input  logic                     ce_in                            \
  );                                                                    \
  endmodule

`define WB_REGFILE_BLACKBOX(NAME, WORDS, WIDTH)                        \
  (* blackbox *)                                                        \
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
  endmodule

// =============================================================================
// Single-port SRAMs
// =============================================================================
`WB_SRAM_BLACKBOX(fakeram7_64x256, 64, 256)
`WB_SRAM_BLACKBOX(fakeram7_256x256, 256, 256)
`WB_SRAM_BLACKBOX(fakeram7_2048x39, 2048, 39)
`WB_SRAM_BLACKBOX(fakeram7_256x32, 256, 32)
`WB_SRAM_BLACKBOX(fakeram7_256x34, 256, 34)
`WB_SRAM_BLACKBOX(fakeram7_128x64, 128, 64)
`WB_SRAM_BLACKBOX(fakeram7_64x21, 64, 21)
`WB_SRAM_BLACKBOX(fakeram7_64x25, 64, 25)
`WB_SRAM_BLACKBOX(fakeram7_64x28, 64, 28)

// =============================================================================
// Register files, one write and one read port
// =============================================================================
`WB_REGFILE_BLACKBOX(fakeregfile_128x64, 128, 64)
`WB_REGFILE_BLACKBOX(fakeregfile_64x64, 64, 64)
`WB_REGFILE_BLACKBOX(fakeregfile_32x46, 32, 46)

`undef WB_SRAM_BLACKBOX
`undef WB_REGFILE_BLACKBOX
