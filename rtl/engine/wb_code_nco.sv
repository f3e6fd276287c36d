// =============================================================================
// wb_code_nco.sv : code NCO, epochs, integration counters and dumps
// =============================================================================
module wb_code_nco
  import wb_pkg::*;
  import wb_engine_pkg::*;
#(
    parameter int NUM_ARMS = 6
) (
    input logic            clk,
          wb_setup_if.unit setup,
          wb_issue_if.nco  issue,
          wb_marker_if.nco marker,
          wb_latch_if.nco  latch,
          wb_final_if.nco  final_state
);

  // ===========================================================================
  // Visit constants
  // ===========================================================================
  logic [            8:1][CODE_MULT_W-1:0] mult;
  logic [     FRAC_W-1:0]                  rate;
  logic [            7:5][CODE_MULT_W-1:0] mult_odd;
  logic [CODE_MULT_W-1:0]                  mult_three;
  logic [     CHIP_W-1:0]                  len_m1;
  logic [     CHIP_W-1:0]                  len_m2;
  logic [    DELAY_W-1:0]                  prompt_shift;
  logic [    INTEG_W-1:0]                  track_last;
  logic [    INTEG_W-1:0]                  data_last;
  logic                                    data_en;

  always_ff @(posedge clk) begin
    if (setup.load) begin
      rate <= setup.rate.code_rate;
      mult_three <= setup.code_mult[3];
      mult_odd <= setup.code_mult[7:5];
      len_m1 <= setup.cfg.code_len - CHIP_W'(1);
      len_m2 <= setup.cfg.code_len - CHIP_W'(2);
      prompt_shift <= DELAY_W'(DLINE_LEN) - prompt_delay(
          NUM_ARMS, setup.cfg.el_spacing, setup.cfg.vv_spacing
      );
      track_last <= setup.cfg.track_len - INTEG_W'(1);
      data_last <= setup.cfg.data_len - INTEG_W'(1);
      data_en <= setup.cfg.data_en && (NUM_ARMS > 3);
    end
  end

  // only the multiples that are not shifts of the rate are kept
  assign mult[1]   = CODE_MULT_W'(rate);
  assign mult[2]   = CODE_MULT_W'(rate) << 1;
  assign mult[3]   = mult_three;
  assign mult[4]   = CODE_MULT_W'(rate) << 2;
  assign mult[7:5] = mult_odd;
  assign mult[8]   = CODE_MULT_W'(rate) << 3;

  // measurement: rate multiple of the code offset, prompt epochs up to m
  logic [  CODE_MULT_W-1:0] meas_mult;
  logic [  CODE_MULT_W-1:0] meas_mult_d;
  logic [BLOCK_SAMPLES-1:0] meas_mask;
  logic [BLOCK_SAMPLES-1:0] meas_mask_d;

  always_comb begin
    meas_mult_d = '0;
    for (int i = 1; i < BLOCK_SAMPLES; i++) begin
      if (latch.set_code_ofs == SAMPLE_OFS_W'(i)) meas_mult_d = setup.code_mult[i];
    end
    for (int i = 0; i < BLOCK_SAMPLES; i++) begin
      meas_mask_d[i] = (SAMPLE_OFS_W'(i) <= latch.set_sample);
    end
  end

  always_ff @(posedge clk) begin
    if (setup.load) begin
      meas_mult <= meas_mult_d;
      meas_mask <= meas_mask_d;
    end
  end

  // ===========================================================================
  // NCO one block ahead of issue
  // ===========================================================================
  // nxt_* is the state of the block after the one at issue, cur_* the state of
  // the block at issue. The markers of the block at issue are registered, so
  // the issue stage sees its epochs without the 34-bit adds in front.
  logic [       FRAC_W-1:0]            nxt_frac;
  logic [       CHIP_W-1:0]            nxt_chip;
  logic                                nxt_epoch;
  logic [       FRAC_W-1:0]            cur_frac;
  logic [       CHIP_W-1:0]            cur_chip;
  logic                                cur_epoch;
  logic                                advance;

  logic [              8:1][ FRAC_W:0] frac_sum;
  logic [              8:1][ADV_W-1:0] whole;
  logic [              8:1]            carry;
  logic [  BLOCK_SAMPLES:0][ADV_W-1:0] adv_new;
  logic [  BLOCK_SAMPLES:0]            adv_is0;
  logic [  BLOCK_SAMPLES:0]            adv_is1;
  logic [  BLOCK_SAMPLES:0]            adv_is2;
  logic [  BLOCK_SAMPLES:0]            epoch_new;
  logic [BLOCK_SAMPLES-1:0]            boc_new;
  logic                                last_new;
  logic                                second_last_new;
  logic [       CHIP_W-1:0]            chip_plus1;
  logic [       CHIP_W-1:0]            chip_plus2;
  logic [       CHIP_W-1:0]            chip_carry0;
  logic [       CHIP_W-1:0]            chip_carry1;
  logic [       CHIP_W-1:0]            chip_new;

  // The carry of the block step is registered one step ahead, so the chip
  // update that depends on it is a select on a register. With f the fraction
  // and c its carry, the next carry is that of f + 2 m less c 2^32, where m is
  // the low 32 bits of 8 r. The carry of the first step is added up from the
  // setup slot in the cycles before the load.
  logic [       FRAC_W+1:0]            twice_sum;
  logic                                step_carry;
  logic                                step_carry_next;
  logic [         FRAC_W:0]            load_sum;
  logic                                load_carry;

  assign twice_sum = {2'b00, nxt_frac} + {1'b0, mult[BLOCK_SAMPLES][FRAC_W-1:0], 1'b0};
  assign step_carry_next = twice_sum[FRAC_W+1] || (!step_carry && twice_sum[FRAC_W]);
  assign load_sum        = {1'b0, setup.dyn.code_frac}
                           + {1'b0, setup.code_mult[BLOCK_SAMPLES][FRAC_W-1:0]};

  always_ff @(posedge clk) begin
    load_carry <= load_sum[FRAC_W];
  end

  always_ff @(posedge clk) begin
    if (setup.load) begin
      step_carry <= load_carry;
    end else if (advance) begin
      step_carry <= step_carry_next;
    end
  end

  // The chip advance of sample i is the whole-chip part of the multiple, a
  // visit constant, plus the carry out of the 32-bit fraction add. Everything
  // behind the adds is a select on that carry, so the adds stay the long path.
  always_comb begin
    for (int i = 1; i <= BLOCK_SAMPLES; i++) begin
      frac_sum[i] = {1'b0, nxt_frac} + {1'b0, mult[i][FRAC_W-1:0]};
      whole[i]    = mult[i][FRAC_W+:ADV_W];
      carry[i]    = (i == BLOCK_SAMPLES) ? step_carry : frac_sum[i][FRAC_W];
    end
  end

  assign last_new        = (nxt_chip == len_m1);
  assign second_last_new = (nxt_chip == len_m2);

  always_comb begin
    adv_new[0]   = '0;
    adv_is0[0]   = 1'b1;
    adv_is1[0]   = 1'b0;
    adv_is2[0]   = 1'b0;
    epoch_new[0] = nxt_epoch;
    boc_new[0]   = nxt_frac[FRAC_W-1];
    for (int i = 1; i <= BLOCK_SAMPLES; i++) begin
      adv_new[i] = whole[i] + ADV_W'(carry[i]);
      adv_is0[i] = !carry[i] && (whole[i] == 2'd0);
      adv_is1[i] = carry[i] ? (whole[i] == 2'd0) : (whole[i] == 2'd1);
      adv_is2[i] = carry[i] ? (whole[i] == 2'd1) : (whole[i] == 2'd2);
      epoch_new[i] = (last_new && adv_is1[i] && adv_is0[i-1])
                     || (second_last_new && adv_is2[i] && adv_is1[i-1]);
    end
    for (int i = 1; i < BLOCK_SAMPLES; i++) begin
      boc_new[i] = frac_sum[i][FRAC_W-1];
    end
  end

  // carry-select chip update, the advance is at most two chips
  assign chip_plus1 = last_new ? '0 : nxt_chip + CHIP_W'(1);
  assign chip_plus2 = last_new ? CHIP_W'(1) : (second_last_new ? '0 : nxt_chip + CHIP_W'(2));

  always_comb begin
    case (whole[BLOCK_SAMPLES])
      2'd0: begin
        chip_carry0 = nxt_chip;
        chip_carry1 = chip_plus1;
      end
      2'd1: begin
        chip_carry0 = chip_plus1;
        chip_carry1 = chip_plus2;
      end
      default: begin
        chip_carry0 = chip_plus2;
        chip_carry1 = chip_plus2;
      end
    endcase
  end

  assign chip_new = carry[BLOCK_SAMPLES] ? chip_carry1 : chip_carry0;

  assign advance  = issue.prime || issue.tok_block;

  // code phase at the code offset, in parallel with the block sums
  localparam int HALF_W = 16;
  localparam int CAND_HIGH_W = CODE_MULT_W - HALF_W;

  logic [HALF_W:0] cand_low;

  assign cand_low = {1'b0, nxt_frac[HALF_W-1:0]} + {1'b0, meas_mult[HALF_W-1:0]};

  always_ff @(posedge clk) begin
    if (setup.load) begin
      nxt_frac  <= setup.dyn.code_frac;
      nxt_chip  <= setup.dyn.code_chip;
      nxt_epoch <= setup.dyn.epoch_next;
    end else if (advance) begin
      nxt_frac  <= frac_sum[BLOCK_SAMPLES][FRAC_W-1:0];
      nxt_chip  <= chip_new;
      nxt_epoch <= epoch_new[BLOCK_SAMPLES];
    end
  end

  // ===========================================================================
  // Markers of the block at issue
  // ===========================================================================
  logic [  BLOCK_SAMPLES:0][ADV_W-1:0] mk_adv;
  logic [  BLOCK_SAMPLES:0]            mk_epoch;
  logic [BLOCK_SAMPLES-1:0]            mk_boc;
  logic                                mk_last;
  logic                                mk_second_last;
  logic [         HALF_W:0]            mk_cand_low;

  always_ff @(posedge clk) begin
    if (advance && !setup.load) begin
      cur_frac       <= nxt_frac;
      cur_chip       <= nxt_chip;
      cur_epoch      <= nxt_epoch;
      mk_adv         <= adv_new;
      mk_epoch       <= epoch_new;
      mk_boc         <= boc_new;
      mk_last        <= last_new;
      mk_second_last <= second_last_new;
      mk_cand_low    <= cand_low;
    end
  end

  // The code phase at the code offset is added in two halves, the low half
  // with the block sums and the high half at issue, so neither cycle holds
  // a 34-bit add ahead of a select.
  logic [CAND_HIGH_W-1:0] cand_high;
  logic [      ADV_W-1:0] cand_adv;

  assign cand_high = CAND_HIGH_W'(cur_frac[FRAC_W-1:HALF_W]) + meas_mult[CODE_MULT_W-1:HALF_W]
                     + CAND_HIGH_W'(mk_cand_low[HALF_W]);
  assign cand_adv = cand_high[CAND_HIGH_W-1-:ADV_W];

  logic [CHIP_W-1:0] cur_plus1;
  logic [CHIP_W-1:0] cur_plus2;
  logic [CHIP_W-1:0] cand_chip;

  assign cur_plus1 = mk_last ? '0 : cur_chip + CHIP_W'(1);
  assign cur_plus2 = mk_last ? CHIP_W'(1) : (mk_second_last ? '0 : cur_chip + CHIP_W'(2));

  always_comb begin
    case (cand_adv)
      2'd0:    cand_chip = cur_chip;
      2'd1:    cand_chip = cur_plus1;
      default: cand_chip = cur_plus2;
    endcase
  end

  // ===========================================================================
  // Prompt epoch and integration counters
  // ===========================================================================
  logic [    DLINE_LEN-1:0] edline;
  logic [   PRIM_CNT_W-1:0] prim_cnt;
  logic [      INTEG_W-1:0] track_cnt;
  logic [      INTEG_W-1:0] data_cnt;
  logic [        SEQ_W-1:0] track_seq;
  logic [        SEQ_W-1:0] data_seq;
  logic [      EXT_LEN-1:0] epoch_ext;
  logic [BLOCK_SAMPLES-1:0] prompt_vec;
  logic                     pe_valid;
  logic [ SAMPLE_OFS_W-1:0] pe_ofs;
  logic                     track_due;
  logic                     data_due;
  logic                     dump_track;
  logic                     dump_data;

  // bit DLINE_LEN + i is sample i of the block at issue
  assign epoch_ext  = {mk_epoch[BLOCK_SAMPLES-1:0], edline};
  assign prompt_vec = BLOCK_SAMPLES'(epoch_ext >> prompt_shift);
  assign pe_valid   = |prompt_vec;

  always_comb begin
    pe_ofs = '0;
    for (int i = 0; i < BLOCK_SAMPLES; i++) begin
      if (prompt_vec[i]) begin
        pe_ofs = SAMPLE_OFS_W'(i);
      end
    end
  end

  // the count compares with the length less one, set up with the visit
  assign track_due = (track_cnt == track_last);
  assign data_due = data_en && (data_cnt == data_last);
  assign dump_track = pe_valid && track_due;
  assign dump_data = pe_valid && data_due;

  assign issue.dump_track_now = dump_track;

  // prompt epochs of the block at issue up to and including the sample of m
  logic meas_epoch;

  assign meas_epoch = |(prompt_vec & meas_mask);

  logic [ DLINE_LEN-1:0] edline_upd;
  logic [PRIM_CNT_W-1:0] prim_cnt_upd;
  logic [   INTEG_W-1:0] track_cnt_upd;
  logic [   INTEG_W-1:0] data_cnt_upd;
  logic [     SEQ_W-1:0] track_seq_upd;
  logic [     SEQ_W-1:0] data_seq_upd;

  always_comb begin
    edline_upd    = edline;
    prim_cnt_upd  = prim_cnt;
    track_cnt_upd = track_cnt;
    data_cnt_upd  = data_cnt;
    track_seq_upd = track_seq;
    data_seq_upd  = data_seq;
    if (issue.tok_block) begin
      edline_upd = epoch_ext[EXT_LEN-1:BLOCK_SAMPLES];
      if (pe_valid) begin
        prim_cnt_upd  = prim_cnt + 1'b1;
        track_cnt_upd = track_due ? '0 : track_cnt + 1'b1;
        track_seq_upd = track_seq + SEQ_W'(track_due);
        if (data_en) begin
          data_cnt_upd = data_due ? '0 : data_cnt + 1'b1;
          data_seq_upd = data_seq + SEQ_W'(data_due);
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (setup.load) begin
      edline    <= setup.dyn.dline_epoch;
      prim_cnt  <= setup.dyn.prim_cnt;
      track_cnt <= setup.dyn.track_cnt;
      data_cnt  <= setup.dyn.data_cnt;
      track_seq <= setup.dyn.track_seq;
      data_seq  <= setup.dyn.data_seq;
    end else begin
      edline    <= edline_upd;
      prim_cnt  <= prim_cnt_upd;
      track_cnt <= track_cnt_upd;
      data_cnt  <= data_cnt_upd;
      track_seq <= track_seq_upd;
      data_seq  <= data_seq_upd;
    end
  end

  // ===========================================================================
  // Outputs
  // ===========================================================================
  assign marker.adv              = mk_adv;
  assign marker.epoch            = mk_epoch[BLOCK_SAMPLES:1];
  assign marker.boc              = mk_boc;
  assign marker.chip_last        = mk_last;
  assign marker.chip_second_last = mk_second_last;
  assign marker.chip_lsb         = cur_chip[WORD_BITS-1:0];
  assign marker.pe_valid         = pe_valid;
  assign marker.pe_ofs           = pe_ofs;
  assign marker.dump_track       = dump_track;
  assign marker.dump_data        = dump_data;
  assign marker.track_seq        = track_seq;
  assign marker.data_seq         = data_seq;

  assign latch.cand_chip         = cand_chip;
  assign latch.cand_frac         = {cand_high[FRAC_W-HALF_W-1:0], mk_cand_low[HALF_W-1:0]};
  assign latch.cand_prim_cnt     = prim_cnt + PRIM_CNT_W'(meas_epoch);

  // state after the last issued block, for the visit end
  assign final_state.code_frac   = issue.tok_block ? nxt_frac : cur_frac;
  assign final_state.code_chip   = issue.tok_block ? nxt_chip : cur_chip;
  assign final_state.epoch_next  = issue.tok_block ? nxt_epoch : cur_epoch;
  assign final_state.dline_epoch = edline_upd;
  assign final_state.prim_cnt    = prim_cnt_upd;
  assign final_state.track_cnt   = track_cnt_upd;
  assign final_state.data_cnt    = data_cnt_upd;
  assign final_state.track_seq   = track_seq_upd;
  assign final_state.data_seq    = data_seq_upd;

endmodule
