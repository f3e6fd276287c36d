// =============================================================================
// wb_acq_chk.sv : acquisition assertions and shadow sums, attached with bind
// =============================================================================
module wb_acq_chk
  import wb_pkg::*;
  import wb_acq_pkg::*;
(
    input logic clk,
    input logic unit_rst_n,
    input acq_state_e state,
    input logic start,
    input logic abort,
    input logic acq_start,
    input logic acq_abort,
    input logic [STREAMS-1:0] lead_valid,
    input logic [STREAMS-1:0] lead_first,
    input logic [STREAMS-1:0] seq_stream_valid,
    input logic [STREAMS-1:0] seq_stream_first,
    input logic pass_take,
    input logic pass_new_bin,
    input logic seq_starting,
    input logic seq_group_last,
    input logic search_run,
    input logic search_done,
    input logic regs_req,
    input logic regs_done,
    input logic code_req,
    input logic [12:0] code_addr,
    input logic code_gnt,
    input logic code_rvalid,
    input logic snap_we,
    input logic data_valid,
    input logic [SNAP_BLK_W-1:0] data_block,
    input logic [COH_LEN_W-1:0] coh_len,
    input logic [NONCOH_W-1:0] noncoh,
    input logic [STEP_W-1:0] hyp_step,
    input logic [PERIOD_W-1:0] period,
    input logic [WIN_CODE_W-1:0] win_code,
    input logic [WIN_BINS_W-1:0] win_bins,
    input logic mix_valid,
    input blk_flags_t mix_flags,
    input mix_t [BLOCK_SAMPLES-1:0] mix_i,
    input mix_t [BLOCK_SAMPLES-1:0] mix_q,
    input logic [STREAMS-1:0][ACQ_CORRELATORS-1:0][BLOCK_SAMPLES-1:0] taps,
    input logic [ACQ_CORRELATORS-1:0][COH_W-1:0] hold_i,
    input logic [ACQ_CORRELATORS-1:0][COH_W-1:0] hold_q,
    input logic [HYP_W-1:0] hyp_count,
    input logic [GROUP_W-1:0] seq_last_group,
    input logic cell_valid,
    input logic [HYP_LOCAL_W-1:0] cell_hyp,
    input logic [GROUP_W-1:0] cell_group,
    input logic [POW_W-1:0] cell_power,
    input logic [POW_W-1:0] peak_power,
    input logic [BIN_W-1:0] peak_bin,
    input logic [HYP_W-1:0] peak_hyp,
    input logic [POW_W-1:0] second_power,
    input logic [BIN_W-1:0] second_bin,
    input logic [HYP_W-1:0] second_hyp,
    input logic [SUM_W-1:0] power_sum
);

  // Checked reset
  logic rst_n;

  wb_chk_reset u_reset (
      .clk       (clk),
      .unit_rst_n(unit_rst_n),
      .rst_n     (rst_n)
  );

  localparam int LAST = ACQ_CORRELATORS - 1;

  // request to done, to which the AHB slave adds a write data cycle on writes
  localparam int ACCESS_CYCLES = 4;

  // ===========================================================================
  // Register bus
  // ===========================================================================
  logic [1:0] access_age_q;

  always_ff @(posedge clk) begin
    if (!rst_n || !regs_req || regs_done) access_age_q <= '0;
    else if (access_age_q != 2'd3) access_age_q <= access_age_q + 2'd1;
  end

  a_access_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
                   regs_req |-> regs_done || (32'(access_age_q) < ACCESS_CYCLES - 1))
  else $error("register access not done within %0d cycles", ACCESS_CYCLES);

  // ===========================================================================
  // Code RAM port
  // ===========================================================================
  a_code_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
                   code_req && !code_gnt && !abort && !start |=> code_req && $stable(
      code_addr
  ));

  // the grant follows the read by a cycle and comes with its data
  a_code_rvalid :
  assert property (@(posedge clk) disable iff (!rst_n) code_rvalid |-> code_gnt);

  // ===========================================================================
  // Port copies
  // ===========================================================================
  // Strobes sent to another block leave from copies loaded a cycle ahead, and
  // must equal the signals they replace in every cycle.
  a_start_copy :
  assert property (@(posedge clk) disable iff (!rst_n) acq_start == start);

  a_abort_copy :
  assert property (@(posedge clk) disable iff (!rst_n) acq_abort == abort);

  a_lead_valid_copy :
  assert property (@(posedge clk) disable iff (!rst_n) lead_valid == seq_stream_valid);

  a_lead_first_copy :
  assert property (@(posedge clk) disable iff (!rst_n) lead_first == seq_stream_first);

  a_pass_take_copy :
  assert property (@(posedge clk) disable iff (!rst_n) pass_take == seq_starting);

  a_pass_new_bin_copy :
  assert property (@(posedge clk) disable iff (!rst_n) pass_take |-> pass_new_bin == seq_group_last);

  // ===========================================================================
  // Snapshot writes and state
  // ===========================================================================
  a_snap_write_capture :
  assert property (@(posedge clk) disable iff (!rst_n) snap_we |-> state == ACQ_CAPTURING);

  a_state_legal :
  assert property (@(posedge clk) disable iff (!rst_n) state inside {ACQ_IDLE, ACQ_CAPTURING,
                   ACQ_SEARCHING, ACQ_DONE, ACQ_ERROR});

  a_enter_busy_by_start :
  assert property (@(posedge clk) disable iff (!rst_n)
                   !(state inside {ACQ_CAPTURING, ACQ_SEARCHING}) ##1
                   (state inside {ACQ_CAPTURING, ACQ_SEARCHING}) |-> $past(
      start
  ));

  a_capture_exit :
  assert property (@(posedge clk) disable iff (!rst_n)
                   state == ACQ_CAPTURING ##1 state != ACQ_CAPTURING
                   |-> state inside {ACQ_IDLE, ACQ_SEARCHING, ACQ_ERROR});

  a_search_exit :
  assert property (@(posedge clk) disable iff (!rst_n)
                   state == ACQ_SEARCHING ##1 state != ACQ_SEARCHING && !$past(
      start
  ) |-> state inside {ACQ_IDLE, ACQ_DONE});

  a_idle_by_abort :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (state inside {ACQ_CAPTURING, ACQ_SEARCHING}) ##1 state == ACQ_IDLE
                   |-> $past(
      abort
  ));

  a_done_after_search :
  assert property (@(posedge clk) disable iff (!rst_n)
                   state != ACQ_DONE ##1 state == ACQ_DONE |-> $past(
      state == ACQ_SEARCHING
  ));

  // ===========================================================================
  // Search configuration
  // ===========================================================================
  // The sequencer takes its last group from hyp_count at the launch, which
  // holds only while the configuration cannot be written during a search.
  localparam int CONFIG_W = HYP_W + COH_LEN_W + NONCOH_W + STEP_W + PERIOD_W + WIN_CODE_W
                            + WIN_BINS_W;

  logic        [CONFIG_W-1:0] search_config;
  int unsigned                groups;

  assign search_config = {hyp_count, coh_len, noncoh, hyp_step, period, win_code, win_bins};
  assign groups        = (32'(hyp_count) + 32'd15) >> HYP_LOCAL_W;

  a_config_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
                   state inside {ACQ_CAPTURING, ACQ_SEARCHING} |=> $stable(
      search_config
  ))
  else $error("search configuration written while busy");

  a_last_group :
  assert property (@(posedge clk) disable iff (!rst_n)
                   search_run |-> 32'(seq_last_group) == groups - 1)
  else $error("sequencer last group %0d for %0d hypotheses", seq_last_group, hyp_count);

  // ===========================================================================
  // K N blocks per pass
  // ===========================================================================
  int unsigned pass_blocks;
  bit          pass_open;
  logic        pass_start;

  assign pass_start = data_valid && (data_block == '0);

  always @(posedge clk) begin
    if (!rst_n || start || abort) begin
      pass_blocks <= 0;
      pass_open   <= 1'b0;
    end else begin
      if (pass_start || search_done) begin
        if (pass_open) begin
          a_pass_blocks :
          assert (pass_blocks == noncoh * coh_len)
          else $error("pass replayed %0d blocks, K N is %0d", pass_blocks, noncoh * coh_len);
        end
        pass_open   <= pass_start;
        pass_blocks <= 0;
      end
      if (data_valid) begin
        pass_blocks <= pass_start ? 1 : pass_blocks + 1;
      end
    end
  end

  // ===========================================================================
  // Shadow coherent and noncoherent sums, in wide integers
  // ===========================================================================
  function automatic longint level(input mix_t value);
    longint magnitude;
    case (value.mag)
      2'd0:    magnitude = 1;
      2'd1:    magnitude = 2;
      2'd2:    magnitude = 3;
      default: magnitude = 6;
    endcase
    return value.neg ? -magnitude : magnitude;
  endfunction

  longint coh_i     [ACQ_CORRELATORS];
  longint coh_q     [ACQ_CORRELATORS];
  longint noncoh_p  [ACQ_CORRELATORS];
  longint hold_i_exp[ACQ_CORRELATORS];
  longint hold_q_exp[ACQ_CORRELATORS];
  longint expected  [              $];
  longint coh_bound;

  assign coh_bound = 48 * longint'(coh_len);

  // The shadow is a model, so it uses blocking updates within one process.
  // verilator lint_off BLKSEQ
  always @(posedge clk) begin
    if (!rst_n || !search_run) begin
      expected.delete();
    end else begin
      for (int h = 0; h < ACQ_CORRELATORS; h++) begin
        if (mix_valid) begin
          longint block_i;
          longint block_q;
          block_i = 0;
          block_q = 0;
          for (int n = 0; n < BLOCK_SAMPLES; n++) begin
            block_i += taps[mix_flags.stream][h][n] ? -level(mix_i[n]) : level(mix_i[n]);
            block_q += taps[mix_flags.stream][h][n] ? -level(mix_q[n]) : level(mix_q[n]);
          end
          if (mix_flags.seg_first) begin
            coh_i[h] = block_i;
            coh_q[h] = block_q;
          end else begin
            coh_i[h] += block_i;
            coh_q[h] += block_q;
          end
          if (mix_flags.seg_last) begin
            hold_i_exp[h] <= coh_i[h];
            hold_q_exp[h] <= coh_q[h];
            a_coh_bound :
            assert (coh_i[h] <= coh_bound && -coh_i[h] <= coh_bound
                    && coh_q[h] <= coh_bound && -coh_q[h] <= coh_bound)
            else $error("coherent sum of correlator %0d beyond 48 N", h);
            if (mix_flags.noncoh_first) noncoh_p[h] = 0;
            noncoh_p[h] += coh_i[h] * coh_i[h] + coh_q[h] * coh_q[h];
            a_power_width :
            assert (noncoh_p[h] < (longint'(1) << POW_W))
            else $error("noncoherent sum beyond %0d bits", POW_W);
            if (mix_flags.noncoh_last) expected.push_back(noncoh_p[h]);
          end
        end
      end

      // cells leave the squarer in hypothesis order
      if (cell_valid) begin
        a_cell_expected :
        assert (expected.size() > 0)
        else $error("cell without a shadow power");
        if (expected.size() > 0) begin
          a_cell_power :
          assert (longint'(cell_power) == expected[0])
          else $error("cell power %0d, shadow %0d", cell_power, expected[0]);
          void'(expected.pop_front());
        end
      end
    end
  end
  // verilator lint_on BLKSEQ

  // the holding registers show the sums two cycles after the last block
  // enters the correlators
  logic [LAST:0] cap_valid;
  logic [LAST:0] hold_check;

  always @(posedge clk) begin
    for (int h = 0; h < ACQ_CORRELATORS; h++) begin
      cap_valid[h]  <= rst_n && search_run && mix_valid && mix_flags.seg_last;
      hold_check[h] <= rst_n && cap_valid[h];
      if (rst_n && hold_check[h]) begin
        a_hold :
        assert (longint'($signed(
            hold_i[h]
        )) == hold_i_exp[h] && longint'($signed(
            hold_q[h]
        )) == hold_q_exp[h])
        else
          $error(
              "holding register %0d: %0d %0d, shadow %0d %0d",
              h,
              $signed(
                  hold_i[h]
              ),
              $signed(
                  hold_q[h]
              ),
              hold_i_exp[h],
              hold_q_exp[h]
          );
      end
    end
  end

  // ===========================================================================
  // Power sum and peaks
  // ===========================================================================
  function automatic bit in_window(input logic [HYP_W-1:0] hyp_a, input logic [BIN_W-1:0] bin_a,
                                   input logic [HYP_W-1:0] hyp_b, input logic [BIN_W-1:0] bin_b);
    longint distance;
    longint bin_gap;
    distance = (longint'(hyp_a) - longint'(hyp_b)) * longint'(hyp_step);
    if (distance < 0) distance = -distance;
    if (longint'(period) - distance < distance) distance = longint'(period) - distance;
    bin_gap = longint'(bin_a) - longint'(bin_b);
    if (bin_gap < 0) bin_gap = -bin_gap;
    return (distance <= longint'(win_code)) && (bin_gap <= longint'(win_bins));
  endfunction

  a_second_below_peak :
  assert property (@(posedge clk) disable iff (!rst_n) second_power <= peak_power);

  // A new peak inside the old peak's window leaves the second peak, which may
  // then lie in the new peak's window. Only a second peak that has just been
  // replaced is known to lie outside it.
  a_second_outside :
  assert property (@(posedge clk) disable iff (!rst_n || start) $changed(
      second_power
  ) && second_power != '0 |-> !in_window(
      peak_hyp, peak_bin, second_hyp, second_bin
  ));

  // The power sum of the cells in range, checked when the search ends
  logic [63:0] shadow_sum;

  always @(posedge clk) begin
    if (!rst_n || start) begin
      shadow_sum <= '0;
    end else begin
      if (cell_valid && ({cell_group, cell_hyp} < hyp_count)) begin
        shadow_sum <= shadow_sum + 64'(cell_power);
      end
      if (search_done) begin
        a_sum :
        assert (power_sum == SUM_W'(shadow_sum))
        else $error("power sum %0d, shadow %0d", power_sum, shadow_sum);
      end
    end
  end

endmodule
