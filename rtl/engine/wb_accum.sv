// =============================================================================
// wb_accum.sv : working accumulators and dump records
// =============================================================================
module wb_accum
  import wb_pkg::*;
  import wb_engine_pkg::*;
#(
    parameter int NUM_ARMS = 6
) (
    input logic             clk,
    input logic             rst_n,
          wb_setup_if.unit  setup,
          wb_psum_if.accum  psum,
          wb_dump_if.engine dump,
          wb_final_if.accum final_state
);

  localparam int ACC_ROW_W = NUM_ARMS * 2 * ACC_W;
  localparam int TRACK_ARMS = (NUM_ARMS > 3) ? NUM_ARMS - 1 : NUM_ARMS;
  localparam bit HAS_DATA = (NUM_ARMS > 3);

  // ===========================================================================
  // Accumulators of each visit in flight
  // ===========================================================================
  logic [ACC_ROW_W-1:0] init_acc[INIT_DEPTH];

  always_ff @(posedge clk) begin
    if (setup.load) begin
      init_acc[setup.tag] <= setup.acc;
    end
  end

  // ===========================================================================
  // B4: accumulate or dump
  // ===========================================================================
  logic [NUM_ARMS-1:0][1:0][ACC_W-1:0] acc;
  logic [NUM_ARMS-1:0][1:0][ACC_W-1:0] acc_base;
  logic [NUM_ARMS-1:0][1:0][ACC_W-1:0] acc_next;
  logic [NUM_ARMS-1:0][1:0][ACC_W-1:0] dump_value;

  assign acc_base = psum.tok_first ? init_acc[psum.tok_tag] : acc;

  always_comb begin
    logic [ACC_W-1:0] pre_ext;
    logic [ACC_W-1:0] post_ext;
    logic             closes;
    for (int a = 0; a < NUM_ARMS; a++) begin
      closes = arm_is_data(NUM_ARMS, a) ? psum.dump_data : psum.dump_track;
      for (int c = 0; c < 2; c++) begin
        pre_ext          = ACC_W'($signed(psum.pre[a][c]));
        post_ext         = ACC_W'($signed(psum.post[a][c]));
        dump_value[a][c] = acc_base[a][c] + pre_ext;
        if (!psum.tok_block) begin
          acc_next[a][c] = acc_base[a][c];
        end else if (closes) begin
          acc_next[a][c] = post_ext;
        end else begin
          acc_next[a][c] = acc_base[a][c] + pre_ext + post_ext;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (psum.tok_valid) begin
      acc <= acc_next;
    end
  end

  // ===========================================================================
  // B4 -> B5: dump records
  // ===========================================================================
  logic track_fire;
  logic data_fire;

  assign track_fire = psum.tok_valid && psum.tok_block && psum.dump_track;
  assign data_fire  = HAS_DATA && psum.tok_valid && psum.tok_block && psum.dump_data;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      dump.ch_valid    <= 1'b0;
      dump.track_valid <= 1'b0;
      dump.data_valid  <= 1'b0;
    end else begin
      dump.ch_valid    <= track_fire || data_fire;
      dump.track_valid <= track_fire;
      dump.data_valid  <= data_fire;
    end
  end

  always_ff @(posedge clk) begin
    if (track_fire || data_fire) begin
      dump.ch <= psum.tok_ch;
    end
    if (track_fire) begin
      dump.track_hdr.seq    <= psum.track_seq;
      dump.track_hdr.blk    <= psum.tok_blk;
      dump.track_hdr.offset <= psum.pe_ofs;
      for (int a = 0; a < TRACK_ARMS; a++) begin
        dump.track_vals[2*a*ACC_W+:2*ACC_W] <= dump_value[a];
      end
    end
    if (data_fire) begin
      dump.data_hdr.seq    <= psum.data_seq;
      dump.data_hdr.blk    <= psum.tok_blk;
      dump.data_hdr.offset <= psum.pe_ofs;
      dump.data_vals       <= dump_value[NUM_ARMS-1];
    end
  end

  assign final_state.acc = acc;

endmodule
