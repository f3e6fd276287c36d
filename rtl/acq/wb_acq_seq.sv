// =============================================================================
// wb_acq_seq.sv : pass sequence over bins, groups and segments
// =============================================================================
module wb_acq_seq
  import wb_pkg::*;
  import wb_acq_pkg::*;
(
    input  logic                                                    clk,
    input  logic                                                    rst_n,
    input  logic                                                    go,
    input  logic                                                    abort,
    input  logic       [     HYP_W-1:0]                             hyp_count,
    input  logic       [     BIN_W-1:0]                             dopp_count,
    input  logic       [ COH_LEN_W-1:0]                             coh_len,
    input  logic       [  NONCOH_W-1:0]                             noncoh,
    input  logic       [    WARM_W-1:0]                             warm_blocks,
    input  logic       [    FREQ_W-1:0]                             dopp_start,
    input  logic       [    FREQ_W-1:0]                             dopp_step,
    output logic       [   STREAMS-1:0]                             lead_valid,
    output logic       [   STREAMS-1:0]                             lead_first,
    output logic                                                    pass_take,
    output logic                                                    pass_new_bin,
    output logic                                                    data_valid,
    output logic       [SNAP_BLK_W-1:0]                             data_block,
    output logic                                                    data_first,
    output blk_flags_t                                              data_flags,
    output pass_ctx_t                                               data_ctx,
    output logic       [   STREAMS-1:0][FREQ_MULTS-1:0][FREQ_W-1:0] stream_mult
);

  localparam int LIFE_W = SNAP_BLK_W + 1;
  localparam int HALF_W = FREQ_W / 2;

  // ===========================================================================
  // Pass length and the point where the next pass starts its warm-up
  // ===========================================================================
  // A pass's stream counts down from W + K N blocks, and its data blocks are
  // the last K N. The next pass starts on the other stream when min(K N, W)
  // blocks are left, so its data follows without a gap when K N >= W.
  logic [LIFE_W-1:0] pass_blocks;
  logic [LIFE_W-1:0] life;
  logic [LIFE_W-1:0] handover;

  always_ff @(posedge clk) begin
    pass_blocks <= LIFE_W'(noncoh) * LIFE_W'(coh_len);
    life        <= pass_blocks + LIFE_W'(warm_blocks);
    handover    <= (pass_blocks < LIFE_W'(warm_blocks)) ? pass_blocks : LIFE_W'(warm_blocks);
  end

  // ===========================================================================
  // Next pass to start
  // ===========================================================================
  logic               more;
  logic [  BIN_W-1:0] next_bin;
  logic [GROUP_W-1:0] next_group;
  logic [ FREQ_W-1:0] next_freq;
  logic               freq_carry;
  logic               freq_high;
  logic [GROUP_W-1:0] last_group;
  logic               next_group_last;
  logic               next_bin_last;
  logic               starting;
  logic               kick;
  logic               last_stream;
  logic               start_stream;

  // The last group is taken at the launch, because hyp_count cannot be
  // written while the unit searches. This keeps hyp_count out of the pass
  // compare, which feeds the next-bin register.
  always_ff @(posedge clk) begin
    if (go) last_group <= GROUP_W'((hyp_count - HYP_W'(1)) >> HYP_LOCAL_W);
  end

  assign next_group_last = (next_group == last_group);
  assign next_bin_last   = (next_bin == dopp_count - BIN_W'(1));

  // ===========================================================================
  // Streams
  // ===========================================================================
  logic      [STREAMS-1:0][LIFE_W-1:0] left;
  logic      [STREAMS-1:0][LIFE_W-1:0] left_next;
  pass_ctx_t [STREAMS-1:0]             stream_ctx;
  logic      [STREAMS-1:0]             in_data;
  logic      [STREAMS-1:0]             stream_valid;
  logic      [STREAMS-1:0]             stream_first;
  logic      [STREAMS-1:0]             valid_next;
  logic      [STREAMS-1:0]             first_next;
  logic                                kick_next;
  logic                                starting_next;
  logic                                last_stream_next;
  logic                                start_stream_next;

  for (genvar stream = 0; stream < STREAMS; stream++) begin : g_stream
    assign stream_valid[stream] = (left[stream] != '0) || stream_first[stream];
    assign in_data[stream]      = (left[stream] != '0) && (left[stream] <= pass_blocks);
    assign stream_first[stream] = starting && (start_stream == 1'(stream));
  end

  assign start_stream = kick ? 1'b0 : !last_stream;

  // The start is decided a cycle ahead, when the last stream has one block
  // more than the handover, so the leads load from a register.
  always_comb begin
    kick_next        = 1'b0;
    starting_next    = 1'b0;
    last_stream_next = 1'b0;
    left_next        = '0;
    if (rst_n && !abort) begin
      kick_next        = go;
      starting_next    = go || (more && !starting && (left[last_stream] == handover + LIFE_W'(1)));
      last_stream_next = (!go && starting) ? start_stream : last_stream;
      for (int stream = 0; stream < STREAMS; stream++) begin
        if (stream_first[stream]) left_next[stream] = life - LIFE_W'(1);
        else if (stream_valid[stream]) left_next[stream] = left[stream] - LIFE_W'(1);
        else left_next[stream] = left[stream];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || abort) begin
      more <= 1'b0;
    end else if (go) begin
      more <= 1'b1;
    end else if (starting) begin
      more <= !(next_group_last && next_bin_last);
    end
  end

  always_ff @(posedge clk) begin
    kick        <= kick_next;
    starting    <= starting_next;
    last_stream <= last_stream_next;
    left        <= left_next;
  end

  // ---------------------------------------------------------------------------
  // Lead strobes to the replica streams
  // ---------------------------------------------------------------------------
  // The strobes leave from registers of their own, loaded from the next state
  // of the stream counters, so they match the counters in every cycle.
  assign start_stream_next = kick_next ? 1'b0 : !last_stream_next;

  for (genvar stream = 0; stream < STREAMS; stream++) begin : g_lead_next
    assign first_next[stream] = starting_next && (start_stream_next == 1'(stream));
    assign valid_next[stream] = (left_next[stream] != '0) || first_next[stream];
  end

  wb_port_reg #(
      .WIDTH     (STREAMS),
      .HAS_ENABLE(1'b0)
  ) u_lead_valid (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (1'b1),
      .d    (valid_next),
      .q    (lead_valid)
  );

  wb_port_reg #(
      .WIDTH     (STREAMS),
      .HAS_ENABLE(1'b0)
  ) u_lead_first (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (1'b1),
      .d    (first_next),
      .q    (lead_first)
  );

  // the bin frequency steps in two halves, long before the next start
  always_ff @(posedge clk) begin
    freq_high <= 1'b0;
    if (go) begin
      next_bin   <= '0;
      next_group <= '0;
      next_freq  <= dopp_start;
    end else if (starting) begin
      if (next_group_last) begin
        next_group <= '0;
        next_bin <= next_bin + BIN_W'(1);
        {freq_carry, next_freq[HALF_W-1:0]} <= {1'b0, next_freq[HALF_W-1:0]}
                                                 + {1'b0, dopp_step[HALF_W-1:0]};
        freq_high <= 1'b1;
      end else begin
        next_group <= next_group + GROUP_W'(1);
      end
    end else if (freq_high) begin
      next_freq[FREQ_W-1:HALF_W] <= next_freq[FREQ_W-1:HALF_W] + dopp_step[FREQ_W-1:HALF_W]
                                    + HALF_W'(freq_carry);
    end
  end

  always_ff @(posedge clk) begin
    for (int stream = 0; stream < STREAMS; stream++) begin
      if (stream_first[stream]) begin
        stream_ctx[stream].bin        <= next_bin;
        stream_ctx[stream].group      <= next_group;
        stream_ctx[stream].final_pass <= next_group_last && next_bin_last;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Pass strobes to the code phase
  // ---------------------------------------------------------------------------
  logic [GROUP_W-1:0] group_next;
  logic [GROUP_W-1:0] last_group_next;

  always_comb begin
    group_next      = next_group;
    last_group_next = last_group;
    if (go) begin
      group_next      = '0;
      last_group_next = GROUP_W'((hyp_count - HYP_W'(1)) >> HYP_LOCAL_W);
    end else if (starting) begin
      group_next = next_group_last ? '0 : next_group + GROUP_W'(1);
    end
  end

  wb_port_reg #(
      .HAS_ENABLE(1'b0)
  ) u_pass_take (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (1'b1),
      .d    (starting_next),
      .q    (pass_take)
  );

  wb_port_reg #(
      .HAS_RESET (1'b0),
      .HAS_ENABLE(1'b0)
  ) u_pass_new_bin (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (1'b1),
      .d    (group_next == last_group_next),
      .q    (pass_new_bin)
  );

  // ===========================================================================
  // Multiples of the bin frequency per stream: f, 3 f, 5 f and 7 f
  // ===========================================================================
  // The sums take two cycles in halves, and the stream copy is written two
  // cycles after the start. The mixer reads the copy until one cycle after
  // the old pass's last block, and the new pass's data comes at least three
  // cycles after its start.
  logic [    FREQ_W-1:0]             freq_new;
  logic                              mult_low;
  logic                              mult_high;
  logic                              mult_stream;
  logic                              mult_stream_high;
  logic [FREQ_MULTS-1:1][HALF_W-1:0] mult_lo;
  logic [FREQ_MULTS-1:1]             mult_carry;
  logic [FREQ_MULTS-1:1][  HALF_W:0] sum_lo;
  logic [FREQ_MULTS-1:1][FREQ_W-1:0] shifted;

  // 3 f = 2 f + f, 5 f = 4 f + f, 7 f = 8 f - f
  always_comb begin
    for (int k = 1; k < FREQ_MULTS; k++) begin
      shifted[k] = freq_new << k;
      if (k == FREQ_MULTS - 1) begin
        sum_lo[k] = {1'b0, shifted[k][HALF_W-1:0]} - {1'b0, freq_new[HALF_W-1:0]};
      end else begin
        sum_lo[k] = {1'b0, shifted[k][HALF_W-1:0]} + {1'b0, freq_new[HALF_W-1:0]};
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || abort) begin
      mult_low  <= 1'b0;
      mult_high <= 1'b0;
    end else begin
      mult_low  <= starting;
      mult_high <= mult_low;
    end
  end

  always_ff @(posedge clk) begin
    if (starting) begin
      freq_new    <= next_freq;
      mult_stream <= start_stream;
    end
    if (mult_low) begin
      mult_stream_high <= mult_stream;
      for (int k = 1; k < FREQ_MULTS; k++) begin
        mult_lo[k]    <= sum_lo[k][HALF_W-1:0];
        mult_carry[k] <= sum_lo[k][HALF_W];
      end
    end
    if (mult_high) begin
      stream_mult[mult_stream_high][0] <= freq_new;
      for (int k = 1; k < FREQ_MULTS; k++) begin
        if (k == FREQ_MULTS - 1) begin
          stream_mult[mult_stream_high][k][FREQ_W-1:HALF_W] <=
              shifted[k][FREQ_W-1:HALF_W] - freq_new[FREQ_W-1:HALF_W] - HALF_W'(mult_carry[k]);
        end else begin
          stream_mult[mult_stream_high][k][FREQ_W-1:HALF_W] <=
              shifted[k][FREQ_W-1:HALF_W] + freq_new[FREQ_W-1:HALF_W] + HALF_W'(mult_carry[k]);
        end
        stream_mult[mult_stream_high][k][HALF_W-1:0] <= mult_lo[k];
      end
    end
  end

  // ===========================================================================
  // Data blocks of the pass in its data phase
  // ===========================================================================
  logic                 data_stream;
  logic                 data_now;
  logic [COH_LEN_W-1:0] seg_block;
  logic [ NONCOH_W-1:0] segment;
  logic                 seg_last;

  assign data_stream = in_data[1];
  assign data_now    = |in_data;
  assign seg_last    = (seg_block == coh_len - COH_LEN_W'(1));

  always_ff @(posedge clk) begin
    if (go) begin
      seg_block <= '0;
      segment   <= '0;
    end else if (data_now) begin
      seg_block <= seg_last ? '0 : seg_block + COH_LEN_W'(1);
      if (seg_last) segment <= (segment == noncoh - NONCOH_W'(1)) ? '0 : segment + NONCOH_W'(1);
    end
  end

  // registered block outputs, ahead of the snapshot read and the mixer
  logic data_start;

  assign data_start = (left[0] == pass_blocks) || (left[1] == pass_blocks);

  always_ff @(posedge clk) begin
    if (!rst_n || abort) data_valid <= 1'b0;
    else data_valid <= data_now;
  end

  // blocks of a pass follow each other, so the block index counts
  always_ff @(posedge clk) begin
    if (data_now) data_block <= data_start ? '0 : data_block + SNAP_BLK_W'(1);
  end

  always_ff @(posedge clk) begin
    data_first              <= data_start;
    data_flags.stream       <= data_stream;
    data_flags.seg_first    <= (seg_block == '0);
    data_flags.seg_last     <= seg_last;
    data_flags.noncoh_first <= (segment == '0);
    data_flags.noncoh_last  <= (segment == noncoh - NONCOH_W'(1));
    data_ctx                <= stream_ctx[data_stream];
  end

endmodule
