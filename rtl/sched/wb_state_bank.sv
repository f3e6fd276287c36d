// =============================================================================
// wb_state_bank.sv : one channel state bank with its port arbiter
// =============================================================================
module wb_state_bank
  import wb_pkg::*;
#(
    parameter int    WIDTH = 64,
    parameter int    DEPTH = 64,
    parameter string MACRO = "fakeram7_64x256"
) (
    input logic clk,
    input logic rst_n,

    // engine, always served
    input  logic             eng_req,
    input  logic             eng_we,
    input  logic [ CH_W-1:0] eng_ch,
    input  logic [WIDTH-1:0] eng_wdata,
    output logic             eng_rvalid,

    // loop assist, served last
    input  logic             loop_req,
    input  logic             loop_we,
    input  logic [ CH_W-1:0] loop_ch,
    input  logic [WIDTH-1:0] loop_wdata,
    output logic             loop_gnt,
    output logic             loop_rvalid,

    // host
    input  logic             host_req,
    input  logic             host_we,
    input  logic [ CH_W-1:0] host_ch,
    input  logic [WIDTH-1:0] host_wdata,
    output logic             host_gnt,

    output logic [WIDTH-1:0] rdata
);

  localparam int ADDR_W = $clog2(DEPTH);

  logic             ram_en;
  logic             ram_we;
  logic [ CH_W-1:0] ram_ch;
  logic [WIDTH-1:0] ram_wdata;

  // ---------------------------------------------------------------------------
  // Arbiter: engine, then host, then loop
  // ---------------------------------------------------------------------------
  assign host_gnt = host_req && !eng_req;
  assign loop_gnt = loop_req && !eng_req && !host_req;

  always_comb begin
    ram_en    = eng_req || loop_req || host_req;
    ram_we    = loop_we;
    ram_ch    = loop_ch;
    ram_wdata = loop_wdata;
    if (eng_req) begin
      ram_we    = eng_we;
      ram_ch    = eng_ch;
      ram_wdata = eng_wdata;
    end else if (host_req) begin
      ram_we    = host_we;
      ram_ch    = host_ch;
      ram_wdata = host_wdata;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      eng_rvalid  <= 1'b0;
      loop_rvalid <= 1'b0;
    end else begin
      eng_rvalid  <= eng_req && !eng_we;
      loop_rvalid <= loop_gnt && !loop_we;
    end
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
