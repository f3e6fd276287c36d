// =============================================================================
// wb_state_bank.sv : one channel state bank with its port select
// =============================================================================
module wb_state_bank
  import wb_pkg::*;
#(
    parameter int    WIDTH = 64,
    parameter int    DEPTH = 64,
    parameter string MACRO = "fakeram7_64x256",
    parameter bit    LOOP  = 1'b1
) (
    input logic clk,
    input logic rst_n,

    // scheduler, engine or host, always served
    input  logic             sched_req,
    input  logic             sched_we,
    input  logic [ CH_W-1:0] sched_ch,
    input  logic [WIDTH-1:0] sched_wdata,
    output logic             sched_rvalid,

    // loop assist, served when the scheduler leaves the bank free, and not
    // used in a bank without its port
    /* verilator lint_off UNUSEDSIGNAL */
    input logic             loop_req,
    input logic             loop_we,
    input logic [ CH_W-1:0] loop_ch,
    input logic [WIDTH-1:0] loop_wdata,
    /* verilator lint_on UNUSEDSIGNAL */

    output logic [WIDTH-1:0] rdata
);

  localparam int ADDR_W = $clog2(DEPTH);

  logic             ram_en;
  logic             ram_we;
  logic [ CH_W-1:0] ram_ch;
  logic [WIDTH-1:0] ram_wdata;

  // ---------------------------------------------------------------------------
  // Port select
  // ---------------------------------------------------------------------------
  // The scheduler gives the loop assist its grant and read valid from the
  // same two requests. A bank without a loop assist port takes the
  // scheduler's request straight.
  if (LOOP) begin : g_loop
    assign ram_en    = sched_req || loop_req;
    assign ram_we    = sched_req ? sched_we : loop_we;
    assign ram_ch    = sched_req ? sched_ch : loop_ch;
    assign ram_wdata = sched_req ? sched_wdata : loop_wdata;
  end else begin : g_sched
    assign ram_en    = sched_req;
    assign ram_we    = sched_we;
    assign ram_ch    = sched_ch;
    assign ram_wdata = sched_wdata;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) sched_rvalid <= 1'b0;
    else sched_rvalid <= sched_req && !sched_we;
  end

  // ---------------------------------------------------------------------------
  // Memory
  // ---------------------------------------------------------------------------
  wb_ram_sp #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH),
      .MACRO(MACRO)
  ) u_ram (
      .clk  (clk),
      .en   (ram_en),
      .we   (ram_we),
      .addr (ADDR_W'(ram_ch)),
      .wdata(ram_wdata),
      .rdata(rdata)
  );

endmodule
