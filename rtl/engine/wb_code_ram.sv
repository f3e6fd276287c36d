// =============================================================================
// wb_code_ram.sv : shared memory code RAM and its three ports
// =============================================================================
module wb_code_ram
  import wb_pkg::*;
#(
    parameter int CODE_SLOTS = 36
) (
    input logic             clk,
    input logic             rst_n,
          wb_coderam_if.ram engine,
          wb_coderam_if.ram acq,
          wb_reg_if.slave   host
);

  localparam int DEPTH = CODE_SLOTS * SLOT_WORDS;
  localparam int RAM_ADDR_W = $clog2(DEPTH);
  localparam int WINDOW_W = 15;
  localparam int HOST_WAIT_W = 2;
  localparam int FILL_WAIT_W = 5;

  // The engine has priority. A host access that has waited HOST_WAIT_MAX
  // cycles, or a fill read that has waited FILL_WAIT_MAX cycles, takes the
  // next cycle and the engine's request waits instead. The engine's code
  // window absorbs both forced slots, and the host and the fill need a bound.
  localparam logic [HOST_WAIT_W-1:0] HOST_WAIT_MAX = 2'd2;
  localparam logic [FILL_WAIT_W-1:0] FILL_WAIT_MAX = 5'd16;

  typedef enum logic [1:0] {
    HOST_IDLE = 2'd0,
    HOST_WAIT = 2'd1,
    HOST_DONE = 2'd2
  } host_state_e;

  // ===========================================================================
  // Host window decode
  // ===========================================================================
  // The window is aligned to its 32 KiB size, so the decode is a bit compare.
  localparam logic [HADDR_W-WINDOW_W-1:0] WINDOW_TAG = CODE_BASE[HADDR_W-1:WINDOW_W];

  if (CODE_BASE[WINDOW_W-1:0] != '0) begin : g_bad_window
    $error("wb_code_ram: code RAM window must be aligned to its size");
  end
  if (DEPTH > (1 << (WINDOW_W - 2))) begin : g_bad_depth
    $error("wb_code_ram: code RAM larger than its window");
  end

  logic [  WINDOW_W-3:0] host_index;
  logic                  host_word_ok;
  logic [RAM_ADDR_W-1:0] host_word;

  assign host_index = host.addr[WINDOW_W-1:2];
  assign host_word_ok = (host.addr[HADDR_W-1:WINDOW_W] == WINDOW_TAG) && (host.addr[1:0] == 2'b00)
                        && (host_index < (WINDOW_W - 2)'(DEPTH));
  assign host_word = RAM_ADDR_W'(host_index);

  // ===========================================================================
  // Host access control
  // ===========================================================================
  host_state_e                   host_state;
  logic        [HOST_WAIT_W-1:0] host_waited;
  logic                          host_pending;
  logic                          host_forced;
  logic                          host_gnt;
  logic                          host_read_q;
  host_state_e                   host_state_next;
  logic        [HOST_WAIT_W-1:0] host_waited_next;
  logic                          host_done_next;
  logic                          host_err_next;

  // No port is granted at a clock edge that resets the unit. A waiting host
  // access holds its request until done, so its forced cycle is known from
  // the wait count alone.
  assign host_pending = rst_n && host.req && host_word_ok
                        && ((host_state == HOST_IDLE) || (host_state == HOST_WAIT));
  assign host_forced = (host_state == HOST_WAIT) && (host_waited == HOST_WAIT_MAX);

  // Next state without a grant. The grant depends on the engine's late
  // request, so it selects last, in front of the registers.
  always_comb begin
    host_state_next  = host_state;
    host_waited_next = host_waited;
    host_done_next   = 1'b0;
    host_err_next    = 1'b0;
    case (host_state)
      HOST_IDLE, HOST_WAIT: begin
        if (host.req && !host_word_ok) begin
          host_state_next = HOST_DONE;
          host_done_next  = 1'b1;
          host_err_next   = 1'b1;
        end else if (host_pending) begin
          host_state_next  = HOST_WAIT;
          host_waited_next = host_waited + 1'b1;
        end
      end
      default: begin
        host_state_next = HOST_IDLE;
      end
    endcase
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      host_state  <= HOST_IDLE;
      host_waited <= '0;
      host.done   <= 1'b0;
      host.err    <= 1'b0;
      host_read_q <= 1'b0;
    end else begin
      host_state  <= host_gnt ? HOST_DONE : host_state_next;
      host_waited <= host_gnt ? '0 : host_waited_next;
      host.done   <= host_gnt || host_done_next;
      host.err    <= host_err_next;
      host_read_q <= host_gnt && !host.we;
    end
  end

  // ===========================================================================
  // Fill wait
  // ===========================================================================
  logic [FILL_WAIT_W-1:0] acq_waited;
  logic                   acq_fresh;
  logic                   acq_forced;
  logic                   acq_gnt;
  logic                   acq_gnt_q;

  // The fill still shows the word it was granted in the cycle of its grant,
  // one cycle after the read, so that request is not served again.
  assign acq_fresh  = acq.req && !acq_gnt_q;

  // A fill read holds its request until granted, so its forced cycle is known
  // from the wait count alone. A forced fill read yields only to a forced
  // host access, so the host bound and the spacing of host refusals hold.
  assign acq_forced = (acq_waited == FILL_WAIT_MAX);

  always_ff @(posedge clk) begin
    if (!rst_n || !acq_fresh || acq_gnt) begin
      acq_waited <= '0;
    end else if (!acq_forced) begin
      acq_waited <= acq_waited + 1'b1;
    end
  end

  // ===========================================================================
  // Port arbitration: engine, then host, then acquisition
  // ===========================================================================
  logic                   engine_open;
  logic                   engine_gnt;
  logic                   host_first;
  logic                   acq_first;
  logic                   other_en;
  logic                   other_we;
  logic [ RAM_ADDR_W-1:0] other_addr;
  logic [CODE_WORD_W-1:0] other_wdata;
  logic                   ram_en;
  logic                   ram_we;
  logic [ RAM_ADDR_W-1:0] ram_addr;
  logic [CODE_WORD_W-1:0] ram_wdata;
  logic [CODE_WORD_W-1:0] ram_rdata;

  // The engine's request arrives from its own block with 150 ps left for
  // the macro pins. It therefore reaches no grant that leaves this unit, and
  // it selects last between its own access and the one chosen without it.
  assign engine_open = !host_forced && !acq_forced;
  assign engine_gnt  = rst_n && engine.req && engine_open;

  assign host_first  = host_pending && (host_forced || !acq_forced);
  assign acq_first   = rst_n && acq_fresh && !host_first && (acq_forced || !host_pending);
  assign host_gnt    = host_first && !engine_gnt;
  assign acq_gnt     = acq_first && !engine_gnt;

  always_comb begin
    other_en    = host_first || acq_first;
    other_we    = acq_first && acq.we;
    other_addr  = RAM_ADDR_W'(acq.addr);
    other_wdata = acq.wdata;
    if (host_first) begin
      other_we    = host.we;
      other_addr  = host_word;
      other_wdata = host.wdata;
    end
  end

  assign ram_en    = engine_gnt || other_en;
  assign ram_we    = engine_gnt ? engine.we : other_we;
  assign ram_addr  = engine_gnt ? RAM_ADDR_W'(engine.addr) : other_addr;
  assign ram_wdata = engine_gnt ? engine.wdata : other_wdata;

  // The engine's grant offers the cycle to its request, if any. The fill's
  // grant comes from a register, one cycle after its read and with its data.
  assign engine.gnt = engine_open;
  assign acq.gnt    = acq_gnt_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      engine.rvalid <= 1'b0;
      acq.rvalid    <= 1'b0;
      acq_gnt_q     <= 1'b0;
    end else begin
      engine.rvalid <= engine_gnt && !engine.we;
      acq.rvalid    <= acq_gnt && !acq.we;
      acq_gnt_q     <= acq_gnt;
    end
  end

  assign engine.rdata = ram_rdata;
  assign acq.rdata    = ram_rdata;
  assign host.rdata   = host_read_q ? ram_rdata : '0;

  // ===========================================================================
  // Storage
  // ===========================================================================
  wb_ram_sp #(
      .DEPTH(DEPTH),
      .WIDTH(CODE_WORD_W),
      .MACRO("fakeram7_2048x39")
  ) u_ram (
      .clk  (clk),
      .en   (ram_en),
      .we   (ram_we),
      .addr (ram_addr),
      .wdata(ram_wdata),
      .rdata(ram_rdata)
  );

endmodule
