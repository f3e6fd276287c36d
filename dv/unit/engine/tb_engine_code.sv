// =============================================================================
// tb_engine_code.sv : code RAM responder with random refusals
// =============================================================================
module tb_engine_code
  import wb_pkg::*;
(
    input logic             clk,
    input logic             rst_n,
    input logic             refuse,
          wb_coderam_if.ram code
);

  import "DPI-C" function int m_code_word(input int addr);

  assign code.gnt = code.req && !refuse;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      code.rvalid <= 1'b0;
    end else begin
      code.rvalid <= code.req && code.gnt;
    end
    if (code.req && code.gnt) begin
      code.rdata <= CODE_WORD_W'(m_code_word(int'(code.addr)));
    end
  end

endmodule
