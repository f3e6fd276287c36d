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
    output logic       [   STREAMS-1:0] lead_valid,
    output logic       [   STREAMS-1:0] lead_first,
    output logic                        pass_take,
    output logic                        pass_new_bin,
    output logic                        data_valid,
    output logic       [SNAP_BLK_W-1:0] data_block,
    output logic                        data_first,
    output blk_flags_t                  data_flags,
    output pass_ctx_t                   data_ctx,
    output logic       [    FREQ_W-1:0] carr_freq,
    output logic       [    FREQ_W-1:0] carr_freq_next
);

  localparam int LIFE_W = SNAP_BLK_W + 1;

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
  logic [GROUP_W-1:0] last_group;
  logic               next_group_last;
  logic               next_bin_last;
  logic               starting;
  logic               kick;
  logic               last_stream;
  logic               start_stream;

  assign last_group      = GROUP_W'((hyp_count - HYP_W'(1)) >> HYP_LOCAL_W);
  assign next_group_last = (next_group == last_group);
  assign next_bin_last   = (next_bin == dopp_count - BIN_W'(1));

  // ===========================================================================
  // Streams
  // ===========================================================================
  logic      [STREAMS-1:0][LIFE_W-1:0] left;
  logic      [STREAMS-1:0][FREQ_W-1:0] stream_freq;
  pass_ctx_t [STREAMS-1:0]             stream_ctx;
  logic      [STREAMS-1:0]             in_data;

  for (genvar stream = 0; stream < STREAMS; stream++) begin : g_stream
    assign lead_valid[stream] = (left[stream] != '0) || lead_first[stream];
    assign in_data[stream]    = (left[stream] != '0) && (left[stream] <= pass_blocks);
    assign lead_first[stream] = starting && (start_stream == 1'(stream));
  end

  assign starting     = kick || (more && (left[last_stream] == handover));
  assign start_stream = kick ? 1'b0 : !last_stream;

  always_ff @(posedge clk) begin
    if (!rst_n || abort) begin
      left        <= '0;
      more        <= 1'b0;
      kick        <= 1'b0;
      last_stream <= 1'b0;
    end else begin
      kick <= go;
      for (int stream = 0; stream < STREAMS; stream++) begin
        if (lead_first[stream]) left[stream] <= life - LIFE_W'(1);
        else if (lead_valid[stream]) left[stream] <= left[stream] - LIFE_W'(1);
      end
      if (go) begin
        more <= 1'b1;
      end else if (starting) begin
        last_stream <= start_stream;
        more        <= !(next_group_last && next_bin_last);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (go) begin
      next_bin   <= '0;
      next_group <= '0;
      next_freq  <= dopp_start;
    end else if (starting) begin
      if (next_group_last) begin
        next_group <= '0;
        next_bin   <= next_bin + BIN_W'(1);
        next_freq  <= next_freq + dopp_step;
      end else begin
        next_group <= next_group + GROUP_W'(1);
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int stream = 0; stream < STREAMS; stream++) begin
      if (lead_first[stream]) begin
        stream_ctx[stream].bin        <= next_bin;
        stream_ctx[stream].group      <= next_group;
        stream_ctx[stream].final_pass <= next_group_last && next_bin_last;
        stream_freq[stream]           <= next_freq;
      end
    end
  end

  assign pass_take    = starting;
  assign pass_new_bin = next_group_last;

  // ===========================================================================
  // Data blocks of the pass in its data phase
  // ===========================================================================
  logic                 data_stream;
  logic                 data_stream_next;
  logic [COH_LEN_W-1:0] seg_block;
  logic [ NONCOH_W-1:0] segment;
  logic                 seg_last;

  assign data_stream      = in_data[1];
  assign data_stream_next = (left[1] > LIFE_W'(1)) && (left[1] <= pass_blocks + LIFE_W'(1));
  assign data_valid       = |in_data;
  assign data_block       = SNAP_BLK_W'(pass_blocks - left[data_stream]);
  assign data_first       = (left[0] == pass_blocks) || (left[1] == pass_blocks);
  assign seg_last         = (seg_block == coh_len - COH_LEN_W'(1));

  always_ff @(posedge clk) begin
    if (go) begin
      seg_block <= '0;
      segment   <= '0;
    end else if (data_valid) begin
      seg_block <= seg_last ? '0 : seg_block + COH_LEN_W'(1);
      if (seg_last) segment <= (segment == noncoh - NONCOH_W'(1)) ? '0 : segment + NONCOH_W'(1);
    end
  end

  assign data_flags.stream       = data_stream;
  assign data_flags.seg_first    = (seg_block == '0);
  assign data_flags.seg_last     = seg_last;
  assign data_flags.noncoh_first = (segment == '0);
  assign data_flags.noncoh_last  = (segment == noncoh - NONCOH_W'(1));
  assign data_ctx                = stream_ctx[data_stream];
  assign carr_freq               = stream_freq[data_stream];
  assign carr_freq_next          = stream_freq[data_stream_next];

endmodule
