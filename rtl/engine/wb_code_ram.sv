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
  localparam int FILL_WAIT_W = 5;

  // The engine reads in every cycle that is not taken by the host or the
  // fill. A host access takes the second cycle after it is seen, and a fill
  // read takes a cycle once it has waited FILL_WAIT_MAX cycles. Both are decided
  // from registers, because the engine's request arrives from its own block
  // with 150 ps left for the macro pins. The engine's code window absorbs
  // both kinds of taken cycle.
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
  host_state_e host_state;
  logic        host_pending;
  logic        host_forced;
  logic        host_gnt;
  logic        host_read_q;
  logic        host_forced_next;

  // No port is granted at a clock edge that resets the unit. A host access
  // holds its request until done, and its second cycle is reserved for it.
  // Host accesses then take cycles at least five apart, the pace of the AHB
  // slave, as the engine's code windows assume.
  assign host_pending = rst_n && host.req && host_word_ok
                        && ((host_state == HOST_IDLE) || (host_state == HOST_WAIT));
  assign host_gnt = host_forced && host_pending;
  assign host_forced_next = host_pending && !host_gnt && (host_state == HOST_WAIT);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      host_state  <= HOST_IDLE;
      host_forced <= 1'b0;
      host.done   <= 1'b0;
      host.err    <= 1'b0;
      host_read_q <= 1'b0;
    end else begin
      host.done   <= 1'b0;
      host.err    <= 1'b0;
      host_forced <= host_forced_next;
      host_read_q <= host_gnt && !host.we;
      case (host_state)
        HOST_IDLE, HOST_WAIT: begin
          if (host.req && !host_word_ok) begin
            host_state <= HOST_DONE;
            host.done  <= 1'b1;
            host.err   <= 1'b1;
          end else if (host_gnt) begin
            host_state <= HOST_DONE;
            host.done  <= 1'b1;
          end else if (host_pending) begin
            host_state <= HOST_WAIT;
          end
        end
        default: begin
          host_state <= HOST_IDLE;
        end
      endcase
    end
  end

  // ===========================================================================
  // Fill wait
  // ===========================================================================
  logic [FILL_WAIT_W-1:0] acq_waited;
  logic [FILL_WAIT_W-1:0] acq_waited_next;
  logic                   acq_fresh;
  logic                   acq_forced;
  logic                   acq_gnt;
  logic                   acq_gnt_q;

  // The fill still shows the word it was granted in the cycle of its grant,
  // one cycle after the read, so that request is not served again.
  assign acq_fresh  = acq.req && !acq_gnt_q;

  // A fill read holds its request until granted, so its cycle is known from
  // the wait count alone. It yields to a host access in that cycle.
  assign acq_forced = (acq_waited == FILL_WAIT_MAX);
  assign acq_gnt    = rst_n && acq_fresh && acq_forced && !host_forced;

  always_comb begin
    acq_waited_next = acq_waited;
    if (!acq_fresh || acq_gnt) begin
      acq_waited_next = '0;
    end else if (!acq_forced) begin
      acq_waited_next = acq_waited + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      acq_waited <= '0;
    end else begin
      acq_waited <= acq_waited_next;
    end
  end

  // ===========================================================================
  // Port arbitration: the engine in every cycle left open
  // ===========================================================================
  logic                   engine_open;
  logic                   engine_open_next;
  logic                   engine_gnt;
  logic                   ram_en;
  logic                   ram_we;
  logic [ RAM_ADDR_W-1:0] ram_addr;
  logic [CODE_WORD_W-1:0] ram_rdata;

  // The open cycle is a register of its own, loaded from the next state of
  // the host and fill reservations, because it leaves the block as the
  // engine's grant.
  assign engine_open_next = !host_forced_next && (acq_waited_next != FILL_WAIT_MAX);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      engine_open <= 1'b1;
    end else begin
      engine_open <= engine_open_next;
    end
  end

  // Only the host writes, so the write data needs no port select. The open
  // cycle selects the engine's address from registers, so its late request
  // reaches only the macro enable.
  assign engine_gnt = rst_n && engine.req && engine_open;

  always_comb begin
    ram_en   = engine_gnt || host_gnt || acq_gnt;
    ram_we   = host_forced && host.we;
    ram_addr = RAM_ADDR_W'(engine.addr);
    if (host_forced) begin
      ram_addr = host_word;
    end else if (acq_forced) begin
      ram_addr = RAM_ADDR_W'(acq.addr);
    end
  end

  // The engine's grant offers the cycle to its request, if any. The fill's
  // grant comes from a register, one cycle after its read and with its data.
  wb_port_reg #(
      .RESET_VALUE(1'b1),
      .HAS_ENABLE (1'b0)
  ) u_engine_gnt (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (1'b1),
      .d    (engine_open_next),
      .q    (engine.gnt)
  );

  wb_port_reg #(
      .HAS_ENABLE(1'b0)
  ) u_acq_gnt (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (1'b1),
      .d    (acq_gnt),
      .q    (acq.gnt)
  );

  wb_port_reg #(
      .HAS_ENABLE(1'b0)
  ) u_acq_rvalid (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (1'b1),
      .d    (acq_gnt),
      .q    (acq.rvalid)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      engine.rvalid <= 1'b0;
      acq_gnt_q     <= 1'b0;
    end else begin
      engine.rvalid <= engine_gnt;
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
      .wdata(host.wdata),
      .rdata(ram_rdata)
  );

endmodule
