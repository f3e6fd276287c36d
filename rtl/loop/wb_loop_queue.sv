// =============================================================================
// wb_loop_queue.sv : loop request queue in a register file
// =============================================================================
module wb_loop_queue #(
    parameter  int NUM_CHANNELS = 64,
    parameter  int ENTRY_W      = 8,
    localparam int PTR_W        = (NUM_CHANNELS > 1) ? $clog2(NUM_CHANNELS) : 1,
    localparam int COUNT_W      = $clog2(NUM_CHANNELS + 1)
) (
    input logic clk,
    input logic rst_n,

    input logic               push,
    input logic [ENTRY_W-1:0] push_entry,

    // the entry follows a pop by one cycle
    input  logic               pop,
    output logic               pop_valid,
    output logic [ENTRY_W-1:0] pop_entry,

    output logic               not_empty,
    output logic [COUNT_W-1:0] count
);

  localparam string MACRO = (NUM_CHANNELS > 32) ? "fakeregfile_64x64" : "fakeregfile_32x46";

  logic [  PTR_W-1:0] wr_ptr_q;
  logic [  PTR_W-1:0] rd_ptr_q;
  logic [COUNT_W-1:0] count_q;
  logic               pop_valid_q;

  // ---------------------------------------------------------------------------
  // Pointers
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wr_ptr_q    <= '0;
      rd_ptr_q    <= '0;
      count_q     <= '0;
      pop_valid_q <= 1'b0;
    end else begin
      if (push) wr_ptr_q <= (32'(wr_ptr_q) == NUM_CHANNELS - 1) ? '0 : wr_ptr_q + PTR_W'(1);
      if (pop) rd_ptr_q <= (32'(rd_ptr_q) == NUM_CHANNELS - 1) ? '0 : rd_ptr_q + PTR_W'(1);
      count_q     <= count_q + COUNT_W'(push) - COUNT_W'(pop);
      pop_valid_q <= pop;
    end
  end

  // ---------------------------------------------------------------------------
  // Storage
  // ---------------------------------------------------------------------------
  wb_ram_1r1w #(
      .DEPTH(NUM_CHANNELS),
      .WIDTH(ENTRY_W),
      .MACRO(MACRO)
  ) u_ram (
      .clk    (clk),
      .wr_en  (push),
      .wr_addr(wr_ptr_q),
      .wr_data(push_entry),
      .rd_en  (pop),
      .rd_addr(rd_ptr_q),
      .rd_data(pop_entry)
  );

  assign pop_valid = pop_valid_q;
  assign not_empty = (count_q != '0);
  assign count     = count_q;

endmodule
