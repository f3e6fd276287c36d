// =============================================================================
// wb_ahb_slave.sv : AHB-Lite slave front end and register bus master
// =============================================================================
module wb_ahb_slave
  import wb_pkg::*;
  import wb_regs_pkg::*;
#(
    parameter int NUM_CHANNELS = 64,
    parameter int NUM_ARMS     = 6,
    parameter int CODE_SLOTS   = 36
) (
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

    // global registers
    output logic [HADDR_W-1:0] look_addr,
    input  logic [       31:0] look_rdata,
    output logic               fast_start,
    output logic [       31:0] fast_wdata,

    // register bus
    wb_reg_if.master checked,
    wb_reg_if.master chan,
    wb_reg_if.master results,
    wb_reg_if.master code,
    wb_reg_if.master meas,
    wb_reg_if.master acq
);

  localparam bit HAS_DATA = (NUM_ARMS == MAX_ARMS);
  localparam int CODE_WORDS = CODE_SLOTS * SLOT_WORDS;
  localparam logic [2:0] SIZE_WORD = 3'b010;

  localparam logic [1:0] REGION_GLOBAL = 2'b00;
  localparam logic [1:0] REGION_CHAN = 2'b01;
  localparam logic [1:0] REGION_CODE = 2'b10;
  localparam logic [1:0] REGION_UNIT = 2'b11;

  localparam logic [2:0] PAGE_SEL_TRACK = 3'b100;
  localparam logic [2:0] PAGE_SEL_DATA = 3'b101;

  localparam int UNITS = 6;
  localparam int UNIT_CHECKED = 0;
  localparam int UNIT_CHAN = 1;
  localparam int UNIT_RESULTS = 2;
  localparam int UNIT_CODE = 3;
  localparam int UNIT_MEAS = 4;
  localparam int UNIT_ACQ = 5;

  typedef enum logic [2:0] {
    TGT_NONE    = 3'd0,
    TGT_GLOBAL  = 3'd1,
    TGT_CHECKED = 3'd2,
    TGT_CHAN    = 3'd3,
    TGT_RESULTS = 3'd4,
    TGT_CODE    = 3'd5,
    TGT_MEAS    = 3'd6,
    TGT_ACQ     = 3'd7
  } target_e;

  typedef enum logic [2:0] {
    ST_IDLE    = 3'd0,
    ST_WDATA   = 3'd1,
    ST_WAIT    = 3'd2,
    ST_ERROR_1 = 3'd3,
    ST_ERROR_2 = 3'd4
  } state_e;

  // ---------------------------------------------------------------------------
  // Address decode
  // ---------------------------------------------------------------------------
  // CTRL and THRESHOLD writes check their data, which arrives after the
  // address phase, so they take the register bus like a unit.
  function automatic target_e decode(input logic [HADDR_W-1:0] addr, input logic write);
    logic    [       CH_W-1:0] channel;
    logic    [CHAN_PAGE_W-1:0] page;
    logic    [           12:0] code_word;
    target_e                   target;

    channel   = addr[CHAN_PAGE_W+:CH_W];
    page      = addr[CHAN_PAGE_W-1:0];
    code_word = addr[14:2];
    target    = TGT_NONE;

    case (addr[17:16])
      REGION_GLOBAL: begin
        if (addr[15:12] == 4'd0) begin
          case (addr[11:0])
            REG_ID, REG_BUILD, REG_BAND_STATUS, REG_HEAD_L1, REG_HEAD_L5, REG_WORST_LAG,
            REG_IRQ_STATUS, REG_IRQ_MASK, REG_ADC_STATUS, REG_ACTIVE_LO, REG_ACTIVE_HI, REG_IF_L1,
            REG_IF_L5:
            target = TGT_GLOBAL;
            REG_CTRL, REG_THRESHOLD: target = write ? TGT_CHECKED : TGT_GLOBAL;
            REG_TRACK_READY_LO, REG_TRACK_READY_HI, REG_DATA_READY_LO, REG_DATA_READY_HI:
            target = TGT_RESULTS;
            default: target = TGT_NONE;
          endcase
        end
      end

      REGION_CHAN: begin
        if (32'(channel) < NUM_CHANNELS) begin
          if (page < wb_regs_pkg::PAGE_TRACK) target = TGT_CHAN;
          else if (page[9:7] == PAGE_SEL_TRACK) target = TGT_RESULTS;
          else if (page[9:7] == PAGE_SEL_DATA && HAS_DATA) target = TGT_RESULTS;
        end
      end

      REGION_CODE: begin
        if (!addr[15] && 32'(code_word) < CODE_WORDS) target = TGT_CODE;
      end

      // each unit decodes its own region and answers ERROR where it has nothing
      REGION_UNIT: begin
        if (!addr[15]) target = addr[14] ? TGT_ACQ : TGT_MEAS;
      end

      default: target = TGT_NONE;
    endcase

    return target;
  endfunction

  // ---------------------------------------------------------------------------
  // Address phase
  // ---------------------------------------------------------------------------
  state_e              state_q;
  target_e             look_target;
  logic    [UNITS-1:0] look_unit;
  logic                look_fast;
  logic                look_error;
  logic                take;
  logic                bad_form;
  logic                accept;
  logic                routed;

  // NONSEQ and SEQ are taken, IDLE and BUSY complete with the zero-wait OKAY
  // that an idle slave shows anyway.
  assign take = HSEL && HREADY && HTRANS[1] && ((state_q == ST_IDLE) || (state_q == ST_ERROR_2));
  assign bad_form = (HSIZE != SIZE_WORD) || (HADDR[1:0] != 2'b00);

  assign look_addr = HADDR[HADDR_W-1:0];
  assign look_target = decode(look_addr, HWRITE);
  assign look_fast = (look_target == TGT_GLOBAL);
  assign look_error = (look_target == TGT_NONE);

  always_comb begin
    look_unit = '0;
    case (look_target)
      TGT_CHECKED: look_unit[UNIT_CHECKED] = 1'b1;
      TGT_CHAN:    look_unit[UNIT_CHAN] = 1'b1;
      TGT_RESULTS: look_unit[UNIT_RESULTS] = 1'b1;
      TGT_CODE:    look_unit[UNIT_CODE] = 1'b1;
      TGT_MEAS:    look_unit[UNIT_MEAS] = 1'b1;
      TGT_ACQ:     look_unit[UNIT_ACQ] = 1'b1;
      default:     look_unit = '0;
    endcase
  end

  assign accept     = take && !bad_form && !look_error;
  assign routed     = accept && !look_fast;
  assign fast_start = accept && look_fast && HWRITE;
  assign fast_wdata = HWDATA;

  // ---------------------------------------------------------------------------
  // Answer select
  // ---------------------------------------------------------------------------
  logic [UNITS-1:0]       unit_q;
  logic [UNITS-1:0]       unit_done;
  logic [UNITS-1:0]       unit_err;
  logic [UNITS-1:0][31:0] unit_rdata;
  logic                   answer_done;
  logic                   answer_err;
  logic [     31:0]       answer_rdata;

  assign answer_done = |(unit_q & unit_done);
  assign answer_err  = |(unit_q & unit_err);

  always_comb begin
    answer_rdata = '0;
    for (int unit = 0; unit < UNITS; unit++) begin
      if (unit_q[unit]) answer_rdata = answer_rdata | unit_rdata[unit];
    end
  end

  // ---------------------------------------------------------------------------
  // Data phase
  // ---------------------------------------------------------------------------
  state_e state_d;
  logic   ready_d;
  logic   resp_d;
  logic   we_q;

  always_comb begin
    state_d = state_q;
    ready_d = 1'b0;
    resp_d  = 1'b0;

    case (state_q)
      ST_IDLE, ST_ERROR_2: begin
        state_d = ST_IDLE;
        ready_d = 1'b1;

        if (take && !accept) begin
          state_d = ST_ERROR_1;
          ready_d = 1'b0;
          resp_d  = 1'b1;
        end else if (routed) begin
          state_d = HWRITE ? ST_WDATA : ST_WAIT;
          ready_d = 1'b0;
        end
      end

      ST_WDATA: state_d = ST_WAIT;

      ST_WAIT: begin
        if (answer_done && answer_err) begin
          state_d = ST_ERROR_1;
          resp_d  = 1'b1;
        end else if (answer_done) begin
          state_d = ST_IDLE;
          ready_d = 1'b1;
        end
      end

      ST_ERROR_1: begin
        state_d = ST_ERROR_2;
        ready_d = 1'b1;
        resp_d  = 1'b1;
      end

      default: begin
        state_d = ST_IDLE;
        ready_d = 1'b1;
      end
    endcase
  end

  // ---------------------------------------------------------------------------
  // Slave registers
  // ---------------------------------------------------------------------------
  logic        hreadyout_q;
  logic        hresp_q;
  logic [31:0] hrdata_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q     <= ST_IDLE;
      hreadyout_q <= 1'b1;
      hresp_q     <= 1'b0;
      hrdata_q    <= '0;
      unit_q      <= '0;
      we_q        <= 1'b0;
    end else begin
      state_q     <= state_d;
      hreadyout_q <= ready_d;
      hresp_q     <= resp_d;

      if (routed) begin
        unit_q <= look_unit;
        we_q   <= HWRITE;
      end

      // A read takes the selected answer in every wait state, so only the
      // select lies in front of these flops.
      if (accept && look_fast && !HWRITE) hrdata_q <= look_rdata;
      else if ((state_q == ST_WAIT) && !we_q) hrdata_q <= answer_rdata;
    end
  end

  // ---------------------------------------------------------------------------
  // Request registers, one set for each unit
  // ---------------------------------------------------------------------------
  // One set for each unit, so that every register drives one port only. A
  // read's request is set at the end of its address phase and a write's at
  // the end of its first data cycle, and both are held until the answer.
  logic [UNITS-1:0]              unit_req_q;
  logic [UNITS-1:0]              unit_we_q;
  logic [UNITS-1:0][HADDR_W-1:0] unit_addr_q;
  logic [UNITS-1:0][       31:0] unit_wdata_q;

  for (genvar unit = 0; unit < UNITS; unit++) begin : g_unit
    logic launch;
    logic hold;

    assign launch = (routed && look_unit[unit] && !HWRITE)
                    || ((state_q == ST_WDATA) && unit_q[unit]);
    assign hold = (state_q == ST_WAIT) && unit_q[unit] && !answer_done;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        unit_req_q[unit] <= 1'b0;
      end else begin
        unit_req_q[unit] <= launch || hold;
      end
    end

    always_ff @(posedge clk) begin
      if (routed && look_unit[unit]) begin
        unit_we_q[unit]   <= HWRITE;
        unit_addr_q[unit] <= look_addr;
      end
      if ((state_q == ST_WDATA) && unit_q[unit]) unit_wdata_q[unit] <= HWDATA;
    end
  end

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------
  assign HREADYOUT                = hreadyout_q;
  assign HRESP                    = hresp_q;
  assign HRDATA                   = hrdata_q;

  assign checked.req              = unit_req_q[UNIT_CHECKED];
  assign checked.we               = unit_we_q[UNIT_CHECKED];
  assign checked.addr             = unit_addr_q[UNIT_CHECKED];
  assign checked.wdata            = unit_wdata_q[UNIT_CHECKED];
  assign unit_done[UNIT_CHECKED]  = checked.done;
  assign unit_err[UNIT_CHECKED]   = checked.err;
  assign unit_rdata[UNIT_CHECKED] = checked.rdata;

  assign chan.req                 = unit_req_q[UNIT_CHAN];
  assign chan.we                  = unit_we_q[UNIT_CHAN];
  assign chan.addr                = unit_addr_q[UNIT_CHAN];
  assign chan.wdata               = unit_wdata_q[UNIT_CHAN];
  assign unit_done[UNIT_CHAN]     = chan.done;
  assign unit_err[UNIT_CHAN]      = chan.err;
  assign unit_rdata[UNIT_CHAN]    = chan.rdata;

  assign results.req              = unit_req_q[UNIT_RESULTS];
  assign results.we               = unit_we_q[UNIT_RESULTS];
  assign results.addr             = unit_addr_q[UNIT_RESULTS];
  assign results.wdata            = unit_wdata_q[UNIT_RESULTS];
  assign unit_done[UNIT_RESULTS]  = results.done;
  assign unit_err[UNIT_RESULTS]   = results.err;
  assign unit_rdata[UNIT_RESULTS] = results.rdata;

  assign code.req                 = unit_req_q[UNIT_CODE];
  assign code.we                  = unit_we_q[UNIT_CODE];
  assign code.addr                = unit_addr_q[UNIT_CODE];
  assign code.wdata               = unit_wdata_q[UNIT_CODE];
  assign unit_done[UNIT_CODE]     = code.done;
  assign unit_err[UNIT_CODE]      = code.err;
  assign unit_rdata[UNIT_CODE]    = code.rdata;

  assign meas.req                 = unit_req_q[UNIT_MEAS];
  assign meas.we                  = unit_we_q[UNIT_MEAS];
  assign meas.addr                = unit_addr_q[UNIT_MEAS];
  assign meas.wdata               = unit_wdata_q[UNIT_MEAS];
  assign unit_done[UNIT_MEAS]     = meas.done;
  assign unit_err[UNIT_MEAS]      = meas.err;
  assign unit_rdata[UNIT_MEAS]    = meas.rdata;

  assign acq.req                  = unit_req_q[UNIT_ACQ];
  assign acq.we                   = unit_we_q[UNIT_ACQ];
  assign acq.addr                 = unit_addr_q[UNIT_ACQ];
  assign acq.wdata                = unit_wdata_q[UNIT_ACQ];
  assign unit_done[UNIT_ACQ]      = acq.done;
  assign unit_err[UNIT_ACQ]       = acq.err;
  assign unit_rdata[UNIT_ACQ]     = acq.rdata;

endmodule
