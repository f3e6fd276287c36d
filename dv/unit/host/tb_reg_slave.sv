// =============================================================================
// tb_reg_slave.sv : register bus slave with random latency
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
           wb_reg_if.slave regs
);

  logic [31:0] memory [logic [HADDR_W-1:0]];
  int          waited;

  // In every 64-byte group, word 15 refuses writes and word 14 refuses reads.
  function automatic bit refused(logic [HADDR_W-1:0] addr, logic write);
    return write ? (addr[5:2] == 4'hf) : (addr[5:2] == 4'he);
  endfunction

  function automatic logic [31:0] stored(logic [HADDR_W-1:0] addr);
    if (memory.exists(addr)) return memory[addr];
    return {14'(SALT), addr} ^ 32'h5a5a_0000;
  endfunction

  assign regs.done  = regs.req && (waited >= latency);
  assign regs.err   = refused(regs.addr, regs.we);
  assign regs.rdata = regs.we ? '0 : stored(regs.addr);

  always @(posedge clk) begin
    if (!rst_n) begin
      waited  <= 0;
      latency <= 0;
    end else if (regs.done) begin
      waited  <= 0;
      latency <= $urandom_range(max_latency);
      if (regs.we && !refused(regs.addr, 1'b1)) memory[regs.addr] = regs.wdata;
    end else if (regs.req) begin
      waited <= waited + 1;
    end
  end

endmodule
