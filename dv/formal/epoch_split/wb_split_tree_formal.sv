// =============================================================================
// wb_split_tree_formal.sv : epoch split proof harness for wb_split_tree
// =============================================================================
module wb_split_tree_formal
  import wb_pkg::*;
(
    input logic                                 clk,
    input logic [BLOCK_SAMPLES-1:0][PROD_W-1:0] term,
    input logic                                 split_en,
    input logic [ SAMPLE_OFS_W-1:0]             split_pos
);

  localparam int SUM_W = PSUM_W + 1;

  logic [PSUM_W-1:0] pre;
  logic [PSUM_W-1:0] post;
  logic [ SUM_W-1:0] whole;
  logic [ SUM_W-1:0] split_sum;

  wb_split_tree u_tree (
      .term     (term),
      .split_en (split_en),
      .split_pos(split_pos),
      .pre      (pre),
      .post     (post)
  );

  // whole block, summed sample by sample
  always_comb begin
    whole = '0;
    for (int n = 0; n < BLOCK_SAMPLES; n++) begin
      whole = whole + SUM_W'($signed(term[n]));
    end
  end

  assign split_sum = SUM_W'($signed(pre)) + SUM_W'($signed(post));

  // pre-epoch plus post-epoch is the whole block, for any products and split
  always_comb begin
    a_split_whole : assert (split_sum == whole);
  end

  a_split_whole_clocked :
  assert property (@(posedge clk) split_sum == whole);

endmodule
