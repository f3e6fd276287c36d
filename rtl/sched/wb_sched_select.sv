// =============================================================================
// wb_sched_select.sv : oldest-first channel selection tree
// =============================================================================
module wb_sched_select
  import wb_pkg::*;
#(
    parameter  int NUM_CHANNELS = 64,
    parameter  int KEY_W        = 9,
    localparam int LEVELS       = (NUM_CHANNELS > 1) ? $clog2(NUM_CHANNELS) : 1,
    // every register stage resolves two compare levels
    localparam int STAGES       = LEVELS / 2
) (
    input  logic                               clk,
    input  logic                               rst_n,
    input  logic [NUM_CHANNELS-1:0]            eligible,
    input  logic [NUM_CHANNELS-1:0][KEY_W-1:0] key,
    output logic                               cand_valid,
    output logic [        CH_W-1:0]            cand_ch,
    output logic [       KEY_W-1:0]            cand_key
);

  localparam int LEAVES = 1 << LEVELS;

  typedef struct packed {
    logic             valid;
    logic [KEY_W-1:0] key;
    logic [CH_W-1:0]  ch;
  } node_t;

  // The right node wins only with a strictly larger lag, so ties go to the
  // lower channel index.
  function automatic logic right_wins(logic left_valid, logic right_valid, logic larger);
    return right_valid && (!left_valid || larger);
  endfunction

  function automatic node_t pick(node_t left, node_t right);
    return right_wins(left.valid, right.valid, right.key > left.key) ? right : left;
  endfunction

  // Two levels in one. The four key compares across the pairs run beside the
  // pair compares instead of after them, so only a select follows the first
  // level.
  function automatic node_t pick4(node_t n0, node_t n1, node_t n2, node_t n3);
    logic  take1;
    logic  take3;
    logic  larger;
    node_t left;
    node_t right;
    logic  gt02;
    logic  gt03;
    logic  gt12;
    logic  gt13;

    gt02   = n2.key > n0.key;
    gt03   = n3.key > n0.key;
    gt12   = n2.key > n1.key;
    gt13   = n3.key > n1.key;

    take1  = right_wins(n0.valid, n1.valid, n1.key > n0.key);
    take3  = right_wins(n2.valid, n3.valid, n3.key > n2.key);
    left   = take1 ? n1 : n0;
    right  = take3 ? n3 : n2;
    larger = take1 ? (take3 ? gt13 : gt12) : (take3 ? gt03 : gt02);

    return right_wins(left.valid, right.valid, larger) ? right : left;
  endfunction

  // ---------------------------------------------------------------------------
  // Comparison tree
  // ---------------------------------------------------------------------------
  // Only the valid bit is reset. Channel bits that a node cannot change are
  // constant, so they need no register.
  for (genvar stage = 0; stage <= STAGES; stage++) begin : g_stage
    node_t nodes[LEAVES >> (2 * stage)];

    if (stage == 0) begin : g_leaves
      for (genvar j = 0; j < LEAVES; j++) begin : g_leaf
        if (j < NUM_CHANNELS) begin : g_used
          assign nodes[j] = '{valid: eligible[j], key: key[j], ch: CH_W'(j)};
        end else begin : g_pad
          assign nodes[j] = '{valid: 1'b0, key: '0, ch: '0};
        end
      end
    end else begin : g_inner
      for (genvar j = 0; j < (LEAVES >> (2 * stage)); j++) begin : g_node
        node_t best;

        assign best = pick4(
            g_stage[stage-1].nodes[4*j],
            g_stage[stage-1].nodes[4*j+1],
            g_stage[stage-1].nodes[4*j+2],
            g_stage[stage-1].nodes[4*j+3]
        );

        always_ff @(posedge clk) begin
          if (!rst_n) nodes[j].valid <= 1'b0;
          else nodes[j].valid <= best.valid;
        end

        always_ff @(posedge clk) begin
          nodes[j].key <= best.key;
          nodes[j].ch  <= best.ch;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Root
  // ---------------------------------------------------------------------------
  node_t root;

  if (LEVELS % 2 == 1) begin : g_odd
    node_t best;

    assign best = pick(g_stage[STAGES].nodes[0], g_stage[STAGES].nodes[1]);

    always_ff @(posedge clk) begin
      if (!rst_n) root.valid <= 1'b0;
      else root.valid <= best.valid;
    end

    always_ff @(posedge clk) begin
      root.key <= best.key;
      root.ch  <= best.ch;
    end
  end else begin : g_even
    assign root = g_stage[STAGES].nodes[0];
  end

  assign cand_valid = root.valid;
  assign cand_ch    = root.ch;
  assign cand_key   = root.key;

endmodule
