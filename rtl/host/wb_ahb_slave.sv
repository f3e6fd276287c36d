// =============================================================================
// wb_ahb_slave.sv : AHB-Lite slave front end
// =============================================================================
module wb_ahb_slave
  import wb_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // AHB-Lite
    input  logic        HSEL,
    // Only HADDR[17:0] is decoded, and NONSEQ and SEQ are handled alike.
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [31:0] HADDR,
    input  logic [ 1:0] HTRANS,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic        HWRITE,
    input  logic [ 2:0] HSIZE,
    // Bursts are taken beat by beat and protection is not checked.
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [ 2:0] HBURST,
    input  logic [ 3:0] HPROT,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic [31:0] HWDATA,
    input  logic        HREADY,
    output logic        HREADYOUT,
    output logic        HRESP,
    output logic [31:0] HRDATA,

    // address-phase decode
    output logic [HADDR_W-1:0] look_addr,
    output logic               look_write,
    input  logic               look_fast,
    input  logic               look_error,
    input  logic [       31:0] look_rdata,

    // zero-wait writes
    output logic               fast_we,
    output logic [HADDR_W-1:0] fast_addr,
    output logic [       31:0] fast_wdata,

    // accesses with wait states
    wb_reg_if.master bus
);

  localparam logic [2:0] SIZE_WORD = 3'b010;

  typedef enum logic [2:0] {
    ST_IDLE    = 3'd0,
    ST_WDATA   = 3'd1,
    ST_WAIT    = 3'd2,
    ST_ERROR_1 = 3'd3,
    ST_ERROR_2 = 3'd4
  } state_e;

  state_e               state_q;
  logic                 hready_q;
  logic                 hresp_q;
  logic   [       31:0] hrdata_q;
  logic                 req_q;
  logic                 we_q;
  logic   [HADDR_W-1:0] addr_q;
  logic   [       31:0] wdata_q;
  logic                 fast_we_q;

  logic                 take;
  logic                 bad_form;

  // ---------------------------------------------------------------------------
  // Address phase
  // ---------------------------------------------------------------------------
  // NONSEQ and SEQ are taken, IDLE and BUSY complete with the zero-wait OKAY
  // that an idle slave shows anyway.
  assign take       = HSEL && HREADY && HTRANS[1] && hready_q;
  assign bad_form   = (HSIZE != SIZE_WORD) || (HADDR[1:0] != 2'b00);

  assign look_addr  = HADDR[HADDR_W-1:0];
  assign look_write = HWRITE;

  // ---------------------------------------------------------------------------
  // Data phase
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q   <= ST_IDLE;
      hready_q  <= 1'b1;
      hresp_q   <= 1'b0;
      hrdata_q  <= '0;
      req_q     <= 1'b0;
      we_q      <= 1'b0;
      addr_q    <= '0;
      wdata_q   <= '0;
      fast_we_q <= 1'b0;
    end else begin
      fast_we_q <= 1'b0;

      case (state_q)
        ST_IDLE, ST_ERROR_2: begin
          state_q  <= ST_IDLE;
          hready_q <= 1'b1;
          hresp_q  <= 1'b0;

          if (take) begin
            addr_q <= HADDR[HADDR_W-1:0];
            we_q   <= HWRITE;

            if (bad_form || look_error) begin
              state_q  <= ST_ERROR_1;
              hready_q <= 1'b0;
              hresp_q  <= 1'b1;
            end else if (look_fast) begin
              if (HWRITE) fast_we_q <= 1'b1;
              else hrdata_q <= look_rdata;
            end else if (HWRITE) begin
              state_q  <= ST_WDATA;
              hready_q <= 1'b0;
            end else begin
              state_q  <= ST_WAIT;
              hready_q <= 1'b0;
              req_q    <= 1'b1;
            end
          end
        end

        ST_WDATA: begin
          state_q <= ST_WAIT;
          wdata_q <= HWDATA;
          req_q   <= 1'b1;
        end

        ST_WAIT: begin
          if (bus.done) begin
            req_q <= 1'b0;

            if (bus.err) begin
              state_q <= ST_ERROR_1;
              hresp_q <= 1'b1;
            end else begin
              state_q  <= ST_IDLE;
              hready_q <= 1'b1;
              if (!we_q) hrdata_q <= bus.rdata;
            end
          end
        end

        ST_ERROR_1: begin
          state_q  <= ST_ERROR_2;
          hready_q <= 1'b1;
        end

        default: begin
          state_q  <= ST_IDLE;
          hready_q <= 1'b1;
          hresp_q  <= 1'b0;
          req_q    <= 1'b0;
        end
      endcase
    end
  end

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------
  assign HREADYOUT  = hready_q;
  assign HRESP      = hresp_q;
  assign HRDATA     = hrdata_q;

  assign fast_we    = fast_we_q;
  assign fast_addr  = addr_q;
  assign fast_wdata = HWDATA;

  assign bus.req    = req_q;
  assign bus.we     = we_q;
  assign bus.addr   = addr_q;
  assign bus.wdata  = wdata_q;

endmodule
