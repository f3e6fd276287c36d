// =============================================================================
// wb_acq_seq.sv : pass sequence over bins, groups and segments
// =============================================================================
module wb_acq_seq
  import wb_pkg::*;
  import wb_acq_pkg::*;
(
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic                        go,
    input  logic                        abort,
    input  logic       [     HYP_W-1:0] hyp_count,
    input  logic       [     BIN_W-1:0] dopp_count,
    input  logic       [ COH_LEN_W-1:0] coh_len,
    input  logic       [  NONCOH_W-1:0] noncoh,
    input  logic       [    WARM_W-1:0] warm_blocks,
    input  logic       [    FREQ_W-1:0] dopp_start,
    input  logic       [    FREQ_W-1:0] dopp_step,
    output logic                        lead_valid,
    output logic                        lead_first,
    output logic                        pass_take,
    output logic                        pass_new_bin,
    output logic                        data_valid,
    output logic       [SNAP_BLK_W-1:0] data_block,
    output blk_flags_t                  data_flags,
    output pass_ctx_t                   data_ctx,
    output logic       [    FREQ_W-1:0] carr_freq
);

  typedef enum logic [1:0] {
    SEQ_IDLE = 2'd0,
    SEQ_WARM = 2'd1,
    SEQ_DATA = 2'd2
  } seq_state_e;

  // ===========================================================================
  // Counters
  // ===========================================================================
  seq_state_e                  seq_state;
  logic       [    WARM_W-1:0] warm_left;
  logic                        first_q;
  logic       [SNAP_BLK_W-1:0] block;
  logic       [ COH_LEN_W-1:0] seg_block;
  logic       [  NONCOH_W-1:0] segment;
  logic       [     BIN_W-1:0] bin;
  logic       [   GROUP_W-1:0] group;
  logic       [   GROUP_W-1:0] last_group;
  logic       [    FREQ_W-1:0] freq;
  logic                        seg_last;
  logic                        pass_last;
  logic                        group_last;
  logic                        bin_last;

  assign last_group = GROUP_W'((hyp_count - HYP_W'(1)) >> HYP_LOCAL_W);
  assign seg_last   = (seg_block == coh_len - COH_LEN_W'(1));
  assign pass_last  = seg_last && (segment == noncoh - NONCOH_W'(1));
  assign group_last = (group == last_group);
  assign bin_last   = (bin == dopp_count - BIN_W'(1));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      seq_state <= SEQ_IDLE;
      first_q   <= 1'b0;
    end else if (go) begin
      seq_state <= SEQ_WARM;
      first_q   <= 1'b1;
    end else if (abort) begin
      seq_state <= SEQ_IDLE;
    end else begin
      first_q <= 1'b0;
      case (seq_state)
        SEQ_WARM: begin
          if (warm_left == WARM_W'(1)) seq_state <= SEQ_DATA;
        end
        SEQ_DATA: begin
          if (pass_last) begin
            seq_state <= (group_last && bin_last) ? SEQ_IDLE : SEQ_WARM;
            first_q   <= 1'b1;
          end
        end
        default: ;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (go) begin
      warm_left <= warm_blocks;
      block     <= '0;
      seg_block <= '0;
      segment   <= '0;
      bin       <= '0;
      group     <= '0;
      freq      <= dopp_start;
    end else begin
      case (seq_state)
        SEQ_WARM: begin
          warm_left <= warm_left - WARM_W'(1);
        end
        SEQ_DATA: begin
          block     <= block + SNAP_BLK_W'(1);
          seg_block <= seg_last ? '0 : seg_block + COH_LEN_W'(1);
          if (seg_last) segment <= segment + NONCOH_W'(1);
          if (pass_last) begin
            warm_left <= warm_blocks;
            block     <= '0;
            segment   <= '0;
            if (group_last) begin
              group <= '0;
              bin   <= bin + BIN_W'(1);
              freq  <= freq + dopp_step;
            end else begin
              group <= group + GROUP_W'(1);
            end
          end
        end
        default: ;
      endcase
    end
  end

  // ===========================================================================
  // Outputs
  // ===========================================================================
  assign lead_valid              = (seq_state == SEQ_WARM) || (seq_state == SEQ_DATA);
  assign lead_first              = first_q && (seq_state == SEQ_WARM);
  assign pass_take               = lead_first;
  assign pass_new_bin            = group_last;

  assign data_valid              = (seq_state == SEQ_DATA);
  assign data_block              = block;

  assign data_flags.seg_first    = (seg_block == '0);
  assign data_flags.seg_last     = seg_last;
  assign data_flags.noncoh_first = (segment == '0);
  assign data_flags.noncoh_last  = (segment == noncoh - NONCOH_W'(1));

  assign data_ctx.bin            = bin;
  assign data_ctx.group          = group;
  assign data_ctx.final_pass     = group_last && bin_last;

  assign carr_freq               = freq;

endmodule
