// =============================================================================
// wb_split_tree.sv : block adder tree split at the prompt epoch
// =============================================================================
module wb_split_tree
  import wb_pkg::*;
(
    input  logic [BLOCK_SAMPLES-1:0][PROD_W-1:0] term,
    input  logic                                 split_en,
    input  logic [ SAMPLE_OFS_W-1:0]             split_pos,
    output logic [       PSUM_W-1:0]             pre,
    output logic [       PSUM_W-1:0]             post
);

  localparam int L1_W = PROD_W + 1;
  localparam int L2_W = PROD_W + 2;

  // ===========================================================================
  // Sample masks
  // ===========================================================================
  logic [BLOCK_SAMPLES-1:0][PROD_W-1:0] pre_term;
  logic [BLOCK_SAMPLES-1:0][PROD_W-1:0] post_term;

  always_comb begin
    for (int i = 0; i < BLOCK_SAMPLES; i++) begin
      if (!split_en || (SAMPLE_OFS_W'(i) < split_pos)) begin
        pre_term[i]  = term[i];
        post_term[i] = '0;
      end else begin
        pre_term[i]  = '0;
        post_term[i] = term[i];
      end
    end
  end

  // ===========================================================================
  // Two trees of three levels
  // ===========================================================================
  logic [3:0][L1_W-1:0] pre_l1;
  logic [3:0][L1_W-1:0] post_l1;
  logic [1:0][L2_W-1:0] pre_l2;
  logic [1:0][L2_W-1:0] post_l2;

  always_comb begin
    for (int j = 0; j < 4; j++) begin
      pre_l1[j]  = L1_W'($signed(pre_term[2*j])) + L1_W'($signed(pre_term[2*j+1]));
      post_l1[j] = L1_W'($signed(post_term[2*j])) + L1_W'($signed(post_term[2*j+1]));
    end
    for (int j = 0; j < 2; j++) begin
      pre_l2[j]  = L2_W'($signed(pre_l1[2*j])) + L2_W'($signed(pre_l1[2*j+1]));
      post_l2[j] = L2_W'($signed(post_l1[2*j])) + L2_W'($signed(post_l1[2*j+1]));
    end
  end

  assign pre  = PSUM_W'($signed(pre_l2[0])) + PSUM_W'($signed(pre_l2[1]));
  assign post = PSUM_W'($signed(post_l2[0])) + PSUM_W'($signed(post_l2[1]));

endmodule
