// =============================================================================
// wb_sched_select.sv : oldest-first channel selection tree
// =============================================================================
module wb_sched_select
  import wb_pkg::*;
#(
    parameter  int NUM_CHANNELS     = 64,
    parameter  int KEY_W            = 9,
    // two compare levels fit one cycle together with the lag subtract
    parameter  int LEVELS_PER_STAGE = 2,
    localparam int LEVELS           = (NUM_CHANNELS > 1) ? $clog2(NUM_CHANNELS) : 1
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
  function automatic node_t pick(node_t left, node_t right);
    if (right.valid && (!left.valid || (right.key > left.key))) return right;
    return left;
  endfunction

  // ---------------------------------------------------------------------------
  // Comparison tree
  // ---------------------------------------------------------------------------
  for (genvar level = 0; level <= LEVELS; level++) begin : g_level
    node_t nodes[LEAVES >> level];

    if (level == 0) begin : g_leaves
      for (genvar j = 0; j < LEAVES; j++) begin : g_leaf
        if (j < NUM_CHANNELS) begin : g_used
          assign nodes[j] = '{valid: eligible[j], key: key[j], ch: CH_W'(j)};
        end else begin : g_pad
          assign nodes[j] = '{valid: 1'b0, key: '0, ch: '0};
        end
      end
    end else begin : g_inner
      for (genvar j = 0; j < (LEAVES >> level); j++) begin : g_node
        node_t best;

        assign best = pick(g_level[level-1].nodes[2*j], g_level[level-1].nodes[2*j+1]);

        if ((level % LEVELS_PER_STAGE == 0) || (level == LEVELS)) begin : g_reg
          always_ff @(posedge clk) begin
            if (!rst_n) nodes[j] <= '0;
            else nodes[j] <= best;
          end
        end else begin : g_comb
          assign nodes[j] = best;
        end
      end
    end
  end

  assign cand_valid = g_level[LEVELS].nodes[0].valid;
  assign cand_ch    = g_level[LEVELS].nodes[0].ch;
  assign cand_key   = g_level[LEVELS].nodes[0].key;

endmodule
