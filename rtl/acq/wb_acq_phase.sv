// =============================================================================
// wb_acq_phase.sv : code phase of the leading replica at every pass start
// =============================================================================
module wb_acq_phase
  import wb_pkg::*;
  import wb_acq_pkg::*;
(
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       start,
    input  logic                       abort,
    input  logic        [  FRAC_W-1:0] code_rate,
    input  logic        [  CHIP_W-1:0] code_len,
    input  logic        [PERIOD_W-1:0] hyp_start,
    input  logic        [  STEP_W-1:0] hyp_step,
    output logic        [  WARM_W-1:0] warm_blocks,
    output logic                       ready,
    input  logic                       pass_take,
    input  logic                       pass_new_bin,
    output code_phase_t                pass_phase
);

  localparam int MUL_W = 16;
  localparam int DIV_W = CHIP_W + QUOT_BITS;
  localparam int STEP_CNT_W = 3;

  typedef enum logic [2:0] {
    PH_IDLE = 3'd0,
    PH_MUL  = 3'd1,
    PH_ADD1 = 3'd2,
    PH_ADD2 = 3'd3,
    PH_DIV  = 3'd4,
    PH_SUB1 = 3'd5,
    PH_SUB2 = 3'd6,
    PH_DONE = 3'd7
  } phase_state_e;

  typedef enum logic [1:0] {
    OP_START = 2'd0,
    OP_WARM  = 2'd1,
    OP_GROUP = 2'd2
  } operand_e;

  // ===========================================================================
  // Operands
  // ===========================================================================
  // The warm-up covers the delay of the last correlator, 15 steps, in blocks.
  logic     [MUL_W-1:0] warm_samples;
  logic     [MUL_W-1:0] group_samples;
  logic     [MUL_W-1:0] operand;
  operand_e             op;

  assign warm_samples  = ((MUL_W'(hyp_step) << 4) - MUL_W'(hyp_step) + MUL_W'(BLOCK_SAMPLES - 1))
                         & ~MUL_W'(BLOCK_SAMPLES - 1);
  assign group_samples = MUL_W'(hyp_step) << 4;
  assign warm_blocks = WARM_W'(warm_samples >> 3);

  always_comb begin
    case (op)
      OP_START: operand = hyp_start;
      OP_WARM:  operand = warm_samples;
      default:  operand = group_samples;
    endcase
  end

  // ===========================================================================
  // Product modulo L 2^32, two 16x16 products and a restoring reduction
  // ===========================================================================
  phase_state_e                  ph_state;
  logic         [   2*MUL_W-1:0] prod_lo;
  logic         [   2*MUL_W-1:0] prod_hi;
  logic         [       MUL_W:0] mid;
  logic         [     MUL_W-1:0] quot_in;
  logic         [     DIV_W-1:0] rem;
  logic         [    FRAC_W-1:0] frac;
  logic         [STEP_CNT_W-1:0] div_step;
  logic         [     DIV_W-1:0] div_sub;
  code_phase_t                   acc;
  code_phase_t                   delta;
  code_phase_t                   base;
  logic         [    FRAC_W-1:0] sub_frac;
  logic                          sub_borrow;
  logic signed  [    CHIP_W+1:0] sub_chip;

  assign div_sub = DIV_W'(code_len) << div_step;

  always_ff @(posedge clk) begin
    case (ph_state)
      PH_MUL: begin
        prod_lo <= operand * code_rate[MUL_W-1:0];
        prod_hi <= operand * code_rate[FRAC_W-1:MUL_W];
      end
      PH_ADD1: begin
        mid             <= MUL_W'(prod_lo >> MUL_W) + prod_hi[MUL_W-1:0];
        frac[MUL_W-1:0] <= prod_lo[MUL_W-1:0];
        quot_in         <= prod_hi[2*MUL_W-1:MUL_W];
      end
      PH_ADD2: begin
        frac[FRAC_W-1:MUL_W] <= mid[MUL_W-1:0];
        rem                  <= DIV_W'(quot_in) + DIV_W'(mid[MUL_W]);
      end
      PH_DIV: begin
        if (rem >= div_sub) rem <= rem - div_sub;
      end
      default: ;
    endcase
  end

  // ---------------------------------------------------------------------------
  // Subtract modulo L 2^32 in two stages: acc - product, or group phase - D
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (ph_state == PH_SUB1) begin
      {sub_borrow, sub_frac} <= {1'b0, acc.frac} - {1'b0, frac};
    end
  end

  always_comb begin
    sub_chip = $signed({2'b00, acc.chip}) - $signed({2'b00, CHIP_W'(rem)}) -
        $signed({{(CHIP_W + 1) {1'b0}}, sub_borrow});
    if (sub_chip < 0) sub_chip = sub_chip + $signed({2'b00, code_len});
  end

  // ===========================================================================
  // Sequence
  // ===========================================================================
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ph_state <= PH_IDLE;
      op       <= OP_START;
      div_step <= '0;
      ready    <= 1'b0;
    end else if (start) begin
      ph_state <= PH_MUL;
      op       <= OP_START;
      ready    <= 1'b0;
    end else if (abort) begin
      ph_state <= PH_IDLE;
    end else begin
      case (ph_state)
        PH_MUL:  ph_state <= PH_ADD1;
        PH_ADD1: ph_state <= PH_ADD2;
        PH_ADD2: begin
          ph_state <= PH_DIV;
          div_step <= STEP_CNT_W'(QUOT_BITS - 1);
        end
        PH_DIV: begin
          div_step <= div_step - STEP_CNT_W'(1);
          if (div_step == '0) ph_state <= (op == OP_GROUP) ? PH_DONE : PH_SUB1;
        end
        PH_SUB1: ph_state <= PH_SUB2;
        PH_SUB2: begin
          ph_state <= PH_MUL;
          op       <= (op == OP_START) ? OP_WARM : OP_GROUP;
        end
        PH_DONE: begin
          ph_state <= PH_IDLE;
          ready    <= 1'b1;
        end
        default: ;
      endcase
    end
  end

  // 0 - A, then - W
  always_ff @(posedge clk) begin
    if (start) begin
      acc <= '0;
    end else if (ph_state == PH_SUB2) begin
      acc.chip <= CHIP_W'(sub_chip);
      acc.frac <= sub_frac;
    end
  end

  always_ff @(posedge clk) begin
    if (ph_state == PH_DONE) begin
      base       <= acc;
      delta.chip <= CHIP_W'(rem);
      delta.frac <= frac;
    end
  end

  // ===========================================================================
  // Pass phases: the base for the first group of a bin, then minus D
  // ===========================================================================
  logic                     upd_pending;
  logic                     upd_new_bin;
  logic        [FRAC_W-1:0] upd_frac;
  logic                     upd_borrow;
  logic signed [CHIP_W+1:0] upd_chip;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      upd_pending <= 1'b0;
    end else begin
      upd_pending <= pass_take;
    end
  end

  always_ff @(posedge clk) begin
    if (pass_take) begin
      upd_new_bin            <= pass_new_bin;
      {upd_borrow, upd_frac} <= {1'b0, pass_phase.frac} - {1'b0, delta.frac};
    end
  end

  always_comb begin
    upd_chip = $signed({2'b00, pass_phase.chip}) - $signed({2'b00, delta.chip}) -
        $signed({{(CHIP_W + 1) {1'b0}}, upd_borrow});
    if (upd_chip < 0) upd_chip = upd_chip + $signed({2'b00, code_len});
  end

  always_ff @(posedge clk) begin
    if (ph_state == PH_DONE) begin
      pass_phase <= acc;
    end else if (upd_pending) begin
      if (upd_new_bin) begin
        pass_phase <= base;
      end else begin
        pass_phase.chip <= CHIP_W'(upd_chip);
        pass_phase.frac <= upd_frac;
      end
    end
  end

endmodule
