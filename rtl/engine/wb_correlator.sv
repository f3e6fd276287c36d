// =============================================================================
// wb_correlator.sv : replica delay line, arm taps and split sums
// =============================================================================
module wb_correlator
  import wb_pkg::*;
  import wb_engine_pkg::*;
#(
    parameter int NUM_ARMS = 6
) (
    input logic              clk,
    input logic              rst_n,
          wb_setup_if.unit   setup,
          wb_replica_if.corr replica,
          wb_mix_if.corr     mix,
          wb_psum_if.corr    psum,
          wb_final_if.corr   final_state
);

  // ===========================================================================
  // Delay line and tap shifts of each visit in flight
  // ===========================================================================
  // Arm a takes bit DLINE_LEN + i - d of the extended line for sample i, so
  // the shift DLINE_LEN - d is worked out when the visit is loaded.
  logic [DLINE_LEN-1:0]              init_track [INIT_DEPTH];
  logic [DLINE_LEN-1:0]              init_data  [INIT_DEPTH];
  logic [ NUM_ARMS-1:0][DELAY_W-1:0] init_shift [INIT_DEPTH];
  logic [ NUM_ARMS-1:0][DELAY_W-1:0] load_shift;

  always_comb begin
    for (int a = 0; a < NUM_ARMS; a++) begin
      load_shift[a] = DELAY_W'(DLINE_LEN) -
          arm_delay(NUM_ARMS, a, setup.cfg.el_spacing, setup.cfg.vv_spacing);
    end
  end

  always_ff @(posedge clk) begin
    if (setup.load) begin
      init_track[setup.tag] <= setup.dyn.dline_track;
      init_data[setup.tag]  <= setup.dyn.dline_data;
      init_shift[setup.tag] <= load_shift;
    end
  end

  // ===========================================================================
  // B2: delay line shift and arm taps
  // ===========================================================================
  logic [DLINE_LEN-1:0]                    dline_track;
  logic [DLINE_LEN-1:0]                    dline_data;
  logic [ NUM_ARMS-1:0][      DELAY_W-1:0] shift;
  logic [DLINE_LEN-1:0]                    base_track;
  logic [DLINE_LEN-1:0]                    base_data;
  logic [ NUM_ARMS-1:0][      DELAY_W-1:0] shift_cur;
  logic [  EXT_LEN-1:0]                    ext_track;
  logic [  EXT_LEN-1:0]                    ext_data;
  logic [ NUM_ARMS-1:0][BLOCK_SAMPLES-1:0] tap;

  assign base_track = replica.tok_first ? init_track[replica.tok_tag] : dline_track;
  assign base_data  = replica.tok_first ? init_data[replica.tok_tag] : dline_data;
  assign shift_cur  = replica.tok_first ? init_shift[replica.tok_tag] : shift;
  assign ext_track  = {replica.track, base_track};
  assign ext_data   = {replica.data, base_data};

  always_comb begin
    for (int a = 0; a < NUM_ARMS; a++) begin
      if (arm_is_data(NUM_ARMS, a)) begin
        tap[a] = BLOCK_SAMPLES'(ext_data >> shift_cur[a]);
      end else begin
        tap[a] = BLOCK_SAMPLES'(ext_track >> shift_cur[a]);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (replica.tok_valid) begin
      dline_track <= replica.tok_block ? ext_track[EXT_LEN-1:BLOCK_SAMPLES] : base_track;
      dline_data  <= replica.tok_block ? ext_data[EXT_LEN-1:BLOCK_SAMPLES] : base_data;
      shift       <= shift_cur;
    end
  end

  // ===========================================================================
  // B2 -> B3 register
  // ===========================================================================
  logic                                        b3_valid;
  logic                                        b3_block;
  logic                                        b3_first;
  logic [         CH_W-1:0]                    b3_ch;
  logic [    BLK_IDX_W-1:0]                    b3_blk;
  logic                                        b3_pe_valid;
  logic [ SAMPLE_OFS_W-1:0]                    b3_pe_ofs;
  logic                                        b3_dump_track;
  logic                                        b3_dump_data;
  logic [        SEQ_W-1:0]                    b3_track_seq;
  logic [        SEQ_W-1:0]                    b3_data_seq;
  logic [     NUM_ARMS-1:0][BLOCK_SAMPLES-1:0] b3_tap;
  mix_t [BLOCK_SAMPLES-1:0]                    b3_mix_i;
  mix_t [BLOCK_SAMPLES-1:0]                    b3_mix_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      b3_valid <= 1'b0;
    end else begin
      b3_valid <= replica.tok_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (replica.tok_valid) begin
      b3_block      <= replica.tok_block;
      b3_first      <= replica.tok_first;
      b3_ch         <= replica.tok_ch;
      b3_blk        <= replica.tok_blk;
      b3_pe_valid   <= replica.pe_valid;
      b3_pe_ofs     <= replica.pe_ofs;
      b3_dump_track <= replica.dump_track;
      b3_dump_data  <= replica.dump_data;
      b3_track_seq  <= replica.track_seq;
      b3_data_seq   <= replica.data_seq;
      b3_tap        <= tap;
    end
    if (mix.tok_valid) begin
      b3_mix_i <= mix.i;
      b3_mix_q <= mix.q;
    end
  end

  // ===========================================================================
  // B3: products and split adder trees
  // ===========================================================================
  // widened to four-bit two's complement only here, at the tree input
  function automatic logic [PROD_W-1:0] product(input mix_t value, input logic flip);
    logic [PROD_W-1:0] magnitude;
    case (value.mag)
      2'd0:    magnitude = PROD_W'(1);
      2'd1:    magnitude = PROD_W'(2);
      2'd2:    magnitude = PROD_W'(3);
      default: magnitude = PROD_W'(6);
    endcase
    return (value.neg ^ flip) ? -magnitude : magnitude;
  endfunction

  logic [NUM_ARMS-1:0][1:0][BLOCK_SAMPLES-1:0][PROD_W-1:0] term;
  logic [NUM_ARMS-1:0][1:0][       PSUM_W-1:0]             pre;
  logic [NUM_ARMS-1:0][1:0][       PSUM_W-1:0]             post;

  always_comb begin
    for (int a = 0; a < NUM_ARMS; a++) begin
      for (int n = 0; n < BLOCK_SAMPLES; n++) begin
        term[a][0][n] = product(b3_mix_i[n], b3_tap[a][n]);
        term[a][1][n] = product(b3_mix_q[n], b3_tap[a][n]);
      end
    end
  end

  for (genvar a = 0; a < NUM_ARMS; a++) begin : g_arm
    for (genvar c = 0; c < 2; c++) begin : g_comp
      wb_split_tree u_tree (
          .term     (term[a][c]),
          .split_en (b3_pe_valid),
          .split_pos(b3_pe_ofs),
          .pre      (pre[a][c]),
          .post     (post[a][c])
      );
    end
  end

  // ===========================================================================
  // B3 -> B4 register
  // ===========================================================================
  logic                                     b4_valid;
  logic                                     b4_block;
  logic [        CH_W-1:0]                  b4_ch;
  logic [   BLK_IDX_W-1:0]                  b4_blk;
  logic [    NUM_ARMS-1:0][1:0][PSUM_W-1:0] b4_pre;
  logic [    NUM_ARMS-1:0][1:0][PSUM_W-1:0] b4_post;
  logic [SAMPLE_OFS_W-1:0]                  b4_pe_ofs;
  logic                                     b4_dump_track;
  logic                                     b4_dump_data;
  logic [       SEQ_W-1:0]                  b4_track_seq;
  logic [       SEQ_W-1:0]                  b4_data_seq;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      b4_valid <= 1'b0;
    end else begin
      b4_valid <= b3_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (b3_valid) begin
      b4_block      <= b3_block;
      b4_ch         <= b3_ch;
      b4_blk        <= b3_blk;
      b4_pre        <= pre;
      b4_post       <= post;
      b4_pe_ofs     <= b3_pe_ofs;
      b4_dump_track <= b3_dump_track;
      b4_dump_data  <= b3_dump_data;
      b4_track_seq  <= b3_track_seq;
      b4_data_seq   <= b3_data_seq;
    end
  end

  assign psum.read_first         = replica.tok_valid && replica.tok_first;
  assign psum.read_tag           = replica.tok_tag;
  assign psum.next_first         = b3_valid && b3_first;
  assign psum.tok_valid          = b4_valid;
  assign psum.tok_block          = b4_block;
  assign psum.tok_ch             = b4_ch;
  assign psum.tok_blk            = b4_blk;
  assign psum.pre                = b4_pre;
  assign psum.post               = b4_post;
  assign psum.pe_ofs             = b4_pe_ofs;
  assign psum.dump_track         = b4_dump_track;
  assign psum.dump_data          = b4_dump_data;
  assign psum.track_seq          = b4_track_seq;
  assign psum.data_seq           = b4_data_seq;

  // ===========================================================================
  // Visit end
  // ===========================================================================
  assign final_state.dline_track = dline_track;
  assign final_state.dline_data  = dline_data;

endmodule
