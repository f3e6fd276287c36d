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
  // The row is written when the setup slot is filled, under the tag the visit
  // takes at its load, and read when the visit's first token is at B2. The
  // visit three loads earlier has read the same entry by then.
  logic [ACC_ROW_W-1:0] init_acc;

  wb_ram_1r1w #(
      .DEPTH(INIT_DEPTH),
      .WIDTH(ACC_ROW_W),
      .MACRO("flops")
  ) u_init_acc (
      .clk    (clk),
      .wr_en  (setup.acc_wr),
      .wr_addr(setup.tag),
      .wr_data(setup.acc),
      .rd_en  (psum.read_first),
      .rd_addr(psum.read_tag),
      .rd_data(init_acc)
  );

  // ===========================================================================
  // B4: accumulate or dump
  // ===========================================================================
  // The accumulators of a visit are loaded when its first token is at B3. By
  // then the visit end has taken the previous visit's accumulators, and the
  // B4 adders start from the register alone.
  logic [NUM_ARMS-1:0][1:0][ACC_W-1:0] acc;
  logic [NUM_ARMS-1:0][1:0][ACC_W-1:0] acc_next;
  logic [NUM_ARMS-1:0][1:0][ACC_W-1:0] dump_value;
  logic [NUM_ARMS-1:0][1:0][ACC_W-1:0] acc_report;

  always_comb begin
    logic [ACC_W-1:0] pre_ext;
    logic [ACC_W-1:0] post_ext;
    logic             closes;
    for (int a = 0; a < NUM_ARMS; a++) begin
      closes = arm_is_data(NUM_ARMS, a) ? psum.dump_data : psum.dump_track;
      for (int c = 0; c < 2; c++) begin
        pre_ext          = ACC_W'($signed(psum.pre[a][c]));
        post_ext         = ACC_W'($signed(psum.post[a][c]));
        dump_value[a][c] = acc[a][c] + pre_ext;
        if (closes) begin
          acc_next[a][c] = post_ext;
        end else begin
          acc_next[a][c] = acc[a][c] + pre_ext + post_ext;
        end
      end
    end
  end

  // The visit end report takes a copy of the accumulators of its own, so the
  // working registers stay off the block boundary.
  always_ff @(posedge clk) begin
    if (psum.next_first) begin
      acc <= init_acc;
    end else if (psum.tok_valid && psum.tok_block) begin
      acc <= acc_next;
    end
  end

  wb_port_reg #(
      .WIDTH    (ACC_ROW_W),
      .HAS_RESET(1'b0)
  ) u_acc_report (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (psum.next_first || (psum.tok_valid && psum.tok_block)),
      .d    (psum.next_first ? init_acc : acc_next),
      .q    (acc_report)
  );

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

  assign final_state.acc = acc_report;

endmodule
