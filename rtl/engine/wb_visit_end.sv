// =============================================================================
// wb_visit_end.sv : final channel state of each visit
// =============================================================================
module wb_visit_end
  import wb_pkg::*;
  import wb_engine_pkg::*;
#(
    parameter int NUM_ARMS = 6
) (
    input logic               clk,
    input logic               rst_n,
          wb_final_if.collect final_state,

    output logic                            end_valid,
    output logic     [            CH_W-1:0] end_ch,
    output logic     [     VISIT_CNT_W-1:0] end_nblk,
    output logic                            end_track_dump,
    output logic                            end_stopped,
    output logic     [       BLK_IDX_W-1:0] end_dump_blk,
    output dyn_row_t                        end_dyn,
    output logic     [NUM_ARMS*2*ACC_W-1:0] end_acc
);

  // The issue-stage state is captured when the visit ends and the carrier
  // phase two cycles later. The cycle count is read three cycles after the end,
  // the delay lines four and the accumulators five, each after the visit's
  // last block has left that stage and before the next visit's first block,
  // which issues two cycles after the end at the earliest, has reached it.
  localparam int END_STAGES = 5;
  localparam int END_DEPTH = 3;
  localparam int PTR_W = 2;

  typedef struct packed {
    logic [CH_W-1:0]        ch;
    logic [VISIT_CNT_W-1:0] nblk;
    logic                   stopped;
    logic                   track_dump;
    logic [BLK_IDX_W-1:0]   dump_blk;
    dyn_row_t               dyn;
  } end_entry_t;

  // ===========================================================================
  // End token pipeline
  // ===========================================================================
  logic [  END_STAGES:1]            stage_valid;
  logic [END_STAGES-1:1][PTR_W-1:0] stage_ptr;
  logic [   CYCLE_W-1:0]            cycles_hold;
  logic [     PTR_W-1:0]            wr_ptr;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage_valid <= '0;
    end else begin
      stage_valid <= {stage_valid[END_STAGES-1:1], final_state.end_now};
    end
  end

  always_ff @(posedge clk) begin
    stage_ptr <= {stage_ptr[END_STAGES-2:1], wr_ptr};
    if (stage_valid[END_STAGES-2]) begin
      cycles_hold <= final_state.carr_cycles;
    end
  end

  // ===========================================================================
  // Issue-stage state at the end cycle
  // ===========================================================================
  end_entry_t entry_in;
  end_entry_t entry[END_DEPTH];

  always_comb begin
    entry_in                     = '0;
    entry_in.ch                  = final_state.ch;
    entry_in.nblk                = final_state.nblk;
    entry_in.stopped             = final_state.stopped;
    entry_in.track_dump          = final_state.track_dump;
    entry_in.dump_blk            = final_state.dump_blk;
    entry_in.dyn.blk_pos         = final_state.blk_pos;
    entry_in.dyn.code_frac       = final_state.code_frac;
    entry_in.dyn.code_chip       = final_state.code_chip;
    entry_in.dyn.epoch_next      = final_state.epoch_next;
    entry_in.dyn.sec_idx         = final_state.sec_idx;
    entry_in.dyn.track_cnt       = final_state.track_cnt;
    entry_in.dyn.data_cnt        = final_state.data_cnt;
    entry_in.dyn.prim_cnt        = final_state.prim_cnt;
    entry_in.dyn.track_seq       = final_state.track_seq;
    entry_in.dyn.data_seq        = final_state.data_seq;
    entry_in.dyn.lfsr_a          = final_state.lfsr_a;
    entry_in.dyn.lfsr_b          = final_state.lfsr_b;
    entry_in.dyn.lfsr_b2         = final_state.lfsr_b2;
    entry_in.dyn.cnt_a           = final_state.cnt_a;
    entry_in.dyn.cnt_b           = final_state.cnt_b;
    entry_in.dyn.dline_epoch     = final_state.dline_epoch;
    entry_in.dyn.buf_valid       = final_state.buf_valid;
    entry_in.dyn.buf_track       = final_state.buf_track;
    entry_in.dyn.buf_data        = final_state.buf_data;
    entry_in.dyn.meas_code_valid = final_state.meas_code_valid;
    entry_in.dyn.meas_chip       = final_state.meas_chip;
    entry_in.dyn.meas_frac       = final_state.meas_frac;
    entry_in.dyn.meas_sec_idx    = final_state.meas_sec_idx;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wr_ptr <= '0;
    end else if (final_state.end_now) begin
      wr_ptr <= (wr_ptr == PTR_W'(END_DEPTH - 1)) ? '0 : wr_ptr + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (final_state.end_now) begin
      entry[wr_ptr] <= entry_in;
    end
    if (stage_valid[2]) begin
      entry[stage_ptr[2]].dyn.carr_phase <= final_state.carr_phase;
    end
  end

  // ===========================================================================
  // Visit end report
  // ===========================================================================
  // The report leaves the block from registers that drive nothing else: the
  // entry is taken a cycle before the accumulators are final, and the cycle
  // count and the delay lines are held from their own stages.
  logic       [DLINE_LEN-1:0] track_hold;
  logic       [DLINE_LEN-1:0] data_hold;
  end_entry_t                 entry_out;

  always_ff @(posedge clk) begin
    if (stage_valid[END_STAGES-1]) begin
      entry_out <= entry[stage_ptr[END_STAGES-1]];
    end
  end

  always_ff @(posedge clk) begin
    if (stage_valid[END_STAGES-1]) begin
      track_hold <= final_state.dline_track;
      data_hold  <= final_state.dline_data;
    end
  end

  always_comb begin
    end_dyn             = entry_out.dyn;
    end_dyn.carr_cycles = cycles_hold;
    end_dyn.dline_track = track_hold;
    end_dyn.dline_data  = data_hold;
  end

  assign end_valid      = stage_valid[END_STAGES];
  assign end_ch         = entry_out.ch;
  assign end_nblk       = entry_out.nblk;
  assign end_stopped    = entry_out.stopped;
  assign end_track_dump = entry_out.track_dump;
  assign end_dump_blk   = entry_out.dump_blk;
  assign end_acc        = final_state.acc;

endmodule
