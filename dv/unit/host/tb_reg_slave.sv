// =============================================================================
// tb_reg_slave.sv : registered register bus slave with random latency
// =============================================================================
module tb_reg_slave
  import wb_pkg::*;
#(
    parameter int SALT = 1
) (
    input  logic           clk,
    input  logic           rst_n,
    input  int             max_latency,
    output int             latency,
    output int             protocol_errors,
           wb_reg_if.slave regs
);

  logic [31:0] memory  [logic [HADDR_W-1:0]];
  int          waited;
  logic        done_q;
  logic        err_q;
  logic [31:0] rdata_q;

  // In every 64-byte group, word 15 refuses writes and word 14 refuses reads.
  function automatic bit refused(logic [HADDR_W-1:0] addr, logic write);
    return write ? (addr[5:2] == 4'hf) : (addr[5:2] == 4'he);
  endfunction

  function automatic logic [31:0] stored(logic [HADDR_W-1:0] addr);
    if (memory.exists(addr)) return memory[addr];
    return {14'(SALT), addr} ^ 32'h5a5a_0000;
  endfunction

  // The answer leaves registers, at the earliest in the cycle after the
  // request. Outside the answer its error and data are noise.
  assign regs.done  = done_q;
  assign regs.err   = err_q;
  assign regs.rdata = rdata_q;

  always @(posedge clk) begin
    if (!rst_n) begin
      waited  <= 0;
      latency <= 0;
      done_q  <= 1'b0;
      err_q   <= 1'b0;
      rdata_q <= '0;
    end else if (done_q) begin
      done_q  <= 1'b0;
      err_q   <= $urandom_range(1);
      rdata_q <= $urandom();
      waited  <= 0;
      latency <= $urandom_range(max_latency);
    end else if (regs.req && (waited >= latency)) begin
      done_q  <= 1'b1;
      err_q   <= refused(regs.addr, regs.we);
      rdata_q <= regs.we ? '0 : stored(regs.addr);
      if (regs.we && !refused(regs.addr, 1'b1)) memory[regs.addr] = regs.wdata;
    end else begin
      err_q   <= $urandom_range(1);
      rdata_q <= $urandom();
      if (regs.req) waited <= waited + 1;
    end
  end

  // No request may follow in the cycle after an answer.
  logic after_done;

  always @(posedge clk) begin
    if (!rst_n) begin
      after_done      <= 1'b0;
      protocol_errors <= 0;
    end else begin
      after_done <= done_q;
      if (after_done && regs.req) begin
        protocol_errors <= protocol_errors + 1;
        $display("ERROR: request in the cycle after an answer of slave %0d", SALT);
      end
    end
  end

endmodule
