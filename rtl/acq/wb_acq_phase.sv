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
  localparam int STEP_CNT_W = 4;
  localparam int CHIP_SUB_W = CHIP_W + 2;

  typedef enum logic [3:0] {
    PH_IDLE = 4'd0,
    PH_LOAD = 4'd1,
    PH_MUL  = 4'd2,
    PH_ADD1 = 4'd3,
    PH_ADD2 = 4'd4,
    PH_DIV  = 4'd5,
    PH_SUB1 = 4'd6,
    PH_SUB2 = 4'd7,
    PH_SUB3 = 4'd8,
    PH_SUB4 = 4'd9,
    PH_DONE = 4'd10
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
  logic     [MUL_W-1:0] warm_next;
  logic     [MUL_W-1:0] warm_samples;
  logic     [MUL_W-1:0] group_samples;
  operand_e             op;

  assign warm_next = ((MUL_W'(hyp_step) << 4) - MUL_W'(hyp_step) + MUL_W'(BLOCK_SAMPLES - 1))
                     & ~MUL_W'(BLOCK_SAMPLES - 1);

  always_ff @(posedge clk) begin
    warm_samples  <= warm_next;
    group_samples <= MUL_W'(hyp_step) << 4;
  end

  wb_port_reg #(
      .WIDTH     (WARM_W),
      .HAS_RESET (1'b0),
      .HAS_ENABLE(1'b0)
  ) u_warm_blocks (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (1'b1),
      .d    (WARM_W'(warm_next >> 3)),
      .q    (warm_blocks)
  );

  // ===========================================================================
  // Product modulo L 2^32: two 16x16 products, one bit a cycle, and a
  // restoring reduction
  // ===========================================================================
  phase_state_e                  ph_state;
  logic         [     MUL_W-1:0] acc_lo;
  logic         [     MUL_W-1:0] acc_hi;
  logic         [     MUL_W-1:0] low_lo;
  logic         [     MUL_W-1:0] low_hi;
  logic         [       MUL_W:0] step_lo;
  logic         [       MUL_W:0] step_hi;
  logic         [       MUL_W:0] mid;
  logic         [     MUL_W-1:0] quot_in;
  logic         [     DIV_W-1:0] rem;
  logic         [     DIV_W-1:0] div_sub;
  logic         [       DIV_W:0] div_diff;
  logic         [    FRAC_W-1:0] frac;
  logic         [STEP_CNT_W-1:0] count;
  code_phase_t                   acc;
  code_phase_t                   delta;
  code_phase_t                   base;
  logic         [     MUL_W-1:0] sub_lo;
  logic         [     MUL_W-1:0] sub_hi;
  logic                          sub_borrow_lo;
  logic                          sub_borrow_hi;
  logic signed  [CHIP_SUB_W-1:0] sub_chip;

  assign step_lo  = {1'b0, acc_lo} + (low_lo[0] ? {1'b0, code_rate[MUL_W-1:0]} : '0);
  assign step_hi  = {1'b0, acc_hi} + (low_lo[0] ? {1'b0, code_rate[FRAC_W-1:MUL_W]} : '0);
  assign div_diff = {1'b0, rem} - {1'b0, div_sub};

  always_ff @(posedge clk) begin
    case (ph_state)
      PH_LOAD: begin
        acc_lo <= '0;
        acc_hi <= '0;
        case (op)
          OP_START: low_lo <= hyp_start;
          OP_WARM:  low_lo <= warm_samples;
          default:  low_lo <= group_samples;
        endcase
        low_hi <= '0;
      end
      PH_MUL: begin
        {acc_lo, low_lo} <= {step_lo, low_lo[MUL_W-1:1]};
        {acc_hi, low_hi} <= {step_hi, low_hi[MUL_W-1:1]};
      end
      PH_ADD1: begin
        mid             <= {1'b0, low_hi} + {1'b0, acc_lo};
        frac[MUL_W-1:0] <= low_lo;
        quot_in         <= acc_hi;
      end
      PH_ADD2: begin
        frac[FRAC_W-1:MUL_W] <= mid[MUL_W-1:0];
        rem                  <= DIV_W'(quot_in) + DIV_W'(mid[MUL_W]);
        div_sub              <= DIV_W'(code_len) << (QUOT_BITS - 1);
      end
      PH_DIV: begin
        if (!div_diff[DIV_W]) rem <= div_diff[DIV_W-1:0];
        div_sub <= div_sub >> 1;
      end
      default: ;
    endcase
  end

  // ---------------------------------------------------------------------------
  // Subtract modulo L 2^32 in four steps: acc - product
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    case (ph_state)
      PH_SUB1: {sub_borrow_lo, sub_lo} <= {1'b0, acc.frac[MUL_W-1:0]} - {1'b0, frac[MUL_W-1:0]};
      PH_SUB2: begin
        {sub_borrow_hi, sub_hi} <= {1'b0, acc.frac[FRAC_W-1:MUL_W]} - {1'b0, frac[FRAC_W-1:MUL_W]}
                                   - (MUL_W + 1)'(sub_borrow_lo);
      end
      PH_SUB3: begin
        sub_chip <= $signed({2'b00, acc.chip}) - $signed({2'b00, CHIP_W'(rem)}) -
            $signed({{(CHIP_W + 1) {1'b0}}, sub_borrow_hi});
      end
      default: ;
    endcase
  end

  // ===========================================================================
  // Sequence
  // ===========================================================================
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ph_state <= PH_IDLE;
      op       <= OP_START;
      count    <= '0;
      ready    <= 1'b0;
    end else if (start) begin
      ph_state <= PH_LOAD;
      op       <= OP_START;
      ready    <= 1'b0;
    end else if (abort) begin
      ph_state <= PH_IDLE;
    end else begin
      case (ph_state)
        PH_LOAD: begin
          ph_state <= PH_MUL;
          count    <= STEP_CNT_W'(MUL_W - 1);
        end
        PH_MUL: begin
          count <= count - STEP_CNT_W'(1);
          if (count == '0) ph_state <= PH_ADD1;
        end
        PH_ADD1: ph_state <= PH_ADD2;
        PH_ADD2: begin
          ph_state <= PH_DIV;
          count    <= STEP_CNT_W'(QUOT_BITS - 1);
        end
        PH_DIV: begin
          count <= count - STEP_CNT_W'(1);
          if (count == '0) ph_state <= (op == OP_GROUP) ? PH_DONE : PH_SUB1;
        end
        PH_SUB1: ph_state <= PH_SUB2;
        PH_SUB2: ph_state <= PH_SUB3;
        PH_SUB3: ph_state <= PH_SUB4;
        PH_SUB4: begin
          ph_state <= PH_LOAD;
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
    end else if (ph_state == PH_SUB4) begin
      acc.chip <= (sub_chip < 0) ? CHIP_W'(sub_chip + $signed(
          {2'b00, code_len}
      )) : CHIP_W'(sub_chip);
      acc.frac <= {sub_hi, sub_lo};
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
  // The update runs in four steps after a pass takes its phase, long before
  // the next pass starts.
  logic        [           2:0] upd_step;
  logic                         upd_new_bin;
  logic        [     MUL_W-1:0] upd_lo;
  logic        [     MUL_W-1:0] upd_hi;
  logic                         upd_borrow_lo;
  logic                         upd_borrow_hi;
  logic signed [CHIP_SUB_W-1:0] upd_chip;
  code_phase_t                  phase_q;
  code_phase_t                  phase_next;
  logic                         phase_load;

  always_ff @(posedge clk) begin
    if (!rst_n || abort) begin
      upd_step <= '0;
    end else begin
      upd_step <= {upd_step[1:0], pass_take};
    end
  end

  always_ff @(posedge clk) begin
    if (pass_take) begin
      upd_new_bin <= pass_new_bin;
      {upd_borrow_lo, upd_lo} <= {1'b0, phase_q.frac[MUL_W-1:0]} - {1'b0, delta.frac[MUL_W-1:0]};
    end
    if (upd_step[0]) begin
      {upd_borrow_hi, upd_hi} <= {1'b0, phase_q.frac[FRAC_W-1:MUL_W]}
                                 - {1'b0, delta.frac[FRAC_W-1:MUL_W]} - (MUL_W + 1)'(upd_borrow_lo);
    end
    if (upd_step[1]) begin
      upd_chip <= $signed({2'b00, phase_q.chip}) - $signed({2'b00, delta.chip}) -
          $signed({{(CHIP_W + 1) {1'b0}}, upd_borrow_hi});
    end
  end

  assign phase_load = (ph_state == PH_DONE) || upd_step[2];

  always_comb begin
    if (ph_state == PH_DONE) begin
      phase_next = acc;
    end else if (upd_new_bin) begin
      phase_next = base;
    end else begin
      phase_next.chip = (upd_chip < 0) ? CHIP_W'(upd_chip + $signed({2'b00, code_len})) :
          CHIP_W'(upd_chip);
      phase_next.frac = {upd_hi, upd_lo};
    end
  end

  always_ff @(posedge clk) begin
    if (phase_load) phase_q <= phase_next;
  end

  wb_port_reg #(
      .WIDTH    ($bits(code_phase_t)),
      .HAS_RESET(1'b0)
  ) u_pass_phase (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (phase_load),
      .d    (phase_next),
      .q    (pass_phase)
  );

endmodule
