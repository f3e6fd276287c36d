// =============================================================================
// tb_engine_pkg.sv : engine testbench jobs, records and row fields
// =============================================================================
package tb_engine_pkg;
  import wb_pkg::*;
  import wb_cfg_pkg::*;

  localparam int ACC_ROW_W = NUM_ARMS * 2 * ACC_W;
  localparam int TRACK_ARMS = (NUM_ARMS > 3) ? NUM_ARMS - 1 : NUM_ARMS;
  localparam int TRACK_W = TRACK_ARMS * 2 * ACC_W;
  localparam int NUM_FIELDS = 24;

  // ===========================================================================
  // Jobs: one channel configuration run for a number of blocks
  // ===========================================================================
  typedef struct {
    string                name;
    cfg_row_t             cfg;
    rate_row_t            rate;
    sec_row_t             sec;
    dyn_row_t             dyn;
    logic [ACC_ROW_W-1:0] acc;
    int                   blocks;
    int                   mode;
    int                   twin;
    int                   lag;
    int                   wrap_sample;
    int                   wrap_ahead;
  } job_t;

  typedef struct packed {
    logic                 data;
    logic [SEQ_W-1:0]     seq;
    logic [BLK_IDX_W-1:0] blk;
    logic [2:0]           ofs;
    logic [TRACK_W-1:0]   vals;
  } rec_t;

  localparam int MODE_RANDOM = 0;
  localparam int MODE_LONG = 1;
  localparam int MODE_SHORT = 2;

  // ===========================================================================
  // Random numbers, fixed seed
  // ===========================================================================
  class tb_rng;
    protected logic [63:0] state;

    function new(input int seed, input logic [63:0] salt);
      state = salt ^ 64'(seed);
    endfunction

    function int unsigned rnd();
      state = state ^ (state << 13);
      state = state ^ (state >> 7);
      state = state ^ (state << 17);
      return state[31:0];
    endfunction

    function int unsigned rnd_range(input int unsigned lo, input int unsigned hi);
      return lo + (rnd() % (hi - lo + 1));
    endfunction
  endclass

  // ===========================================================================
  // Job list: directed cases first, then random ones
  // ===========================================================================
  class tb_engine_jobs extends tb_rng;
    function new(input int seed);
      super.new(seed, 64'h9E37_79B9_7F4A_7C15);
    endfunction

    function logic [LFSR_W-1:0] rnd_lfsr();
      logic [LFSR_W-1:0] v;
      v = LFSR_W'(rnd());
      return (v == '0) ? LFSR_W'(1) : v;
    endfunction

    function void random_job(output job_t j, input string name);
      int len;
      int slots;
      j = '{default: '0};
      j.name   = name;
      j.blocks = int'(rnd_range(300, 700));
      j.mode   = MODE_RANDOM;
      j.twin   = -1;
      j.lag    = int'(rnd_range(0, 300));
      j.wrap_sample = -1;
      j.wrap_ahead = 0;

      j.cfg.code_src = (rnd() % 10 < 3) ? CODE_SRC_MEMORY : CODE_SRC_LFSR;
      case (rnd() % 10)
        0:       len = 1023;
        1:       len = 10230;
        2:       len = int'(rnd_range(1000, 5000));
        default: len = int'(rnd_range(CODE_LEN_MIN, 400));
      endcase
      j.cfg.code_len = CHIP_W'(len);
      slots = (len + 4095) / 4096;
      j.cfg.track_slot = SLOT_W'(rnd_range(0, CODE_SLOTS - slots));
      j.cfg.data_slot = SLOT_W'(rnd_range(0, CODE_SLOTS - slots));
      j.cfg.boc_en = rnd() % 3 == 0;
      j.cfg.sec_en = rnd() % 3 == 0;
      j.cfg.data_en = rnd() % 2 == 0;
      j.cfg.lfsr_a_taps = rnd_lfsr();
      j.cfg.lfsr_a_out = rnd_lfsr();
      j.cfg.lfsr_a_init = rnd_lfsr();
      j.cfg.lfsr_a_short = (rnd() % 2 == 0) ? '0 : LFSR_W'(rnd_range(1, 300));
      j.cfg.lfsr_b_taps = rnd_lfsr();
      j.cfg.lfsr_b_out = rnd_lfsr();
      j.cfg.lfsr_b_init = rnd_lfsr();
      j.cfg.lfsr_b_short = (rnd() % 2 == 0) ? '0 : LFSR_W'(rnd_range(1, 300));
      j.cfg.lfsr_b2_init = rnd_lfsr();
      j.cfg.el_spacing = SPACING_W'(rnd_range(1, 16));
      j.cfg.vv_spacing = SPACING_W'(rnd_range(int'(j.cfg.el_spacing), 16));
      j.cfg.track_len = INTEG_W'(rnd_range(1, 3));
      j.cfg.data_len = INTEG_W'(rnd_range(1, 4));

      j.rate.band = band_e'(rnd() % NUM_BANDS);
      j.rate.carr_freq = rnd();
      j.rate.code_rate = (rnd() % 5 < 2) ? CODE_RATE_MAX : rnd_range(32'h1000_0000, 32'h4000_0000);

      j.sec.sec_len = SEC_LEN_W'(rnd_range(1, SEC_MAX));
      j.sec.sec_chips = {rnd(), rnd(), rnd(), rnd()};

      j.dyn.carr_phase = rnd();
      j.dyn.carr_cycles = rnd();
      j.dyn.code_frac = rnd();
      // a set epoch flag is only consistent with chip 0 at the start of a period
      j.dyn.code_chip = (rnd() % 8 == 0) ? '0 : CHIP_W'(rnd_range(0, len - 1));
      j.dyn.epoch_next = (j.dyn.code_chip == '0) && (rnd() % 2 == 0);
      j.dyn.sec_idx = SEC_IDX_W'(rnd_range(0, int'(j.sec.sec_len) - 1));
      j.dyn.track_cnt = INTEG_W'(rnd_range(0, int'(j.cfg.track_len) - 1));
      j.dyn.data_cnt = INTEG_W'(rnd_range(0, int'(j.cfg.data_len) - 1));
      j.dyn.prim_cnt = PRIM_CNT_W'(rnd());
      j.dyn.track_seq = SEQ_W'(rnd());
      j.dyn.data_seq = SEQ_W'(rnd());
      j.dyn.lfsr_a = LFSR_W'(rnd());
      j.dyn.lfsr_b = LFSR_W'(rnd());
      j.dyn.lfsr_b2 = LFSR_W'(rnd());
      j.dyn.cnt_a = (j.cfg.lfsr_a_short != 0) ?
          LFSR_W'(rnd_range(0, int'(j.cfg.lfsr_a_short) - 1)) : LFSR_W'(rnd_range(0, len - 1));
      j.dyn.cnt_b = (j.cfg.lfsr_b_short != 0) ?
          LFSR_W'(rnd_range(0, int'(j.cfg.lfsr_b_short) - 1)) : LFSR_W'(rnd_range(0, len - 1));
      j.dyn.dline_track = rnd();
      j.dyn.dline_data = rnd();
      j.dyn.dline_epoch = '0;
      j.dyn.buf_track = {rnd(), rnd()};
      j.dyn.buf_data = {rnd(), rnd()};
      j.dyn.buf_valid = (j.cfg.code_src == CODE_SRC_MEMORY) ? 1'b0 : 1'(rnd());
      for (int a = 0; a < NUM_ARMS * 2; a++) begin
        j.acc[a*ACC_W+:ACC_W] = ACC_W'(rnd());
      end
    endfunction

    // an LFSR code with short period and a high rate, for many dumps
    function void quick_lfsr(ref job_t j);
      j.cfg.code_src   = CODE_SRC_LFSR;
      j.cfg.code_len   = CHIP_W'(rnd_range(CODE_LEN_MIN, 96));
      j.dyn.code_chip  = CHIP_W'(rnd_range(1, int'(j.cfg.code_len) - 1));
      j.dyn.epoch_next = 1'b0;
      j.dyn.cnt_a      = '0;
      j.dyn.cnt_b      = '0;
      j.rate.code_rate = rnd_range(32'h3800_0000, 32'h4000_0000);
      j.cfg.track_len  = INTEG_W'(1);
      j.dyn.track_cnt  = '0;
    endfunction

    function void memory_job(ref job_t j, input int len, input int slot, input int data_slot,
                             input int chip);
      j.cfg.code_src   = CODE_SRC_MEMORY;
      j.cfg.code_len   = CHIP_W'(len);
      j.cfg.track_slot = SLOT_W'(slot);
      j.cfg.data_slot  = SLOT_W'(data_slot);
      j.cfg.data_en    = data_slot >= 0;
      j.dyn.code_chip  = CHIP_W'(chip);
      j.dyn.epoch_next = 1'b0;
      j.dyn.buf_valid  = 1'b0;
      j.rate.code_rate = CODE_RATE_MAX;
    endfunction

    // Carrier word and phase that put a just-wrapped phase at the start of
    // block start + ahead, where the job is measured at one sample. The code
    // stays far from its epoch, so no dump ends a visit.
    function void wrap_job(output job_t j, input string name, input logic [31:0] word,
                           input int sample, input logic [31:0] phase, input int ahead);
      random_job(j, name);
      j.cfg.code_src    = CODE_SRC_LFSR;
      j.cfg.code_len    = 14'd10230;
      j.dyn.code_chip   = 14'd100;
      j.dyn.epoch_next  = 1'b0;
      j.rate.code_rate  = 32'h1000_0000;
      j.rate.carr_freq  = word;
      j.dyn.carr_phase  = phase - 32'(8 * ahead) * word;
      j.dyn.carr_cycles = 32'd712437006;
      j.blocks          = ahead + 200;
      j.mode            = MODE_LONG;
      j.lag             = 300;
      j.wrap_sample     = sample;
      j.wrap_ahead      = ahead;
    endfunction

    // prompt delay in samples (E/L spacing in the small build, VE/VL in the large)
    function void set_prompt(ref job_t j, input int delay);
      if (NUM_ARMS > 3) begin
        j.cfg.vv_spacing = SPACING_W'(delay);
        j.cfg.el_spacing = SPACING_W'((delay > 1) ? delay / 2 : 1);
      end else begin
        j.cfg.el_spacing = SPACING_W'(delay);
        j.cfg.vv_spacing = SPACING_W'(delay);
      end
    endfunction

    task build(ref job_t jobs[$]);
      job_t j;

      // one configuration in long visits and in short ones
      random_job(j, "split_long");
      quick_lfsr(j);
      j.cfg.code_len   = 14'd64;
      j.dyn.code_chip  = 14'd5;
      j.rate.code_rate = CODE_RATE_MAX;
      j.blocks         = 900;
      j.mode           = MODE_LONG;
      j.lag            = 200;
      j.twin           = 1;
      jobs.push_back(j);
      j.name = "split_short";
      j.mode = MODE_SHORT;
      j.twin = 0;
      jobs.push_back(j);

      // epoch on the first and on the last sample of a block
      random_job(j, "epoch_first");
      quick_lfsr(j);
      j.cfg.code_len   = 14'd64;
      j.rate.code_rate = CODE_RATE_MAX;
      j.dyn.code_chip  = 14'd63;
      j.dyn.code_frac  = 32'hC000_0000;
      j.dyn.epoch_next = 1'b0;
      j.cfg.track_len  = 8'd1;
      j.dyn.track_cnt  = '0;
      set_prompt(j, 7);
      j.blocks = 700;
      jobs.push_back(j);
      j.name = "epoch_last";
      set_prompt(j, 6);
      jobs.push_back(j);

      // Doppler stretching the dump period by one sample every fourth period
      random_job(j, "doppler");
      quick_lfsr(j);
      j.cfg.code_len   = 14'd64;
      j.dyn.code_chip  = 14'd10;
      j.rate.code_rate = 32'h3FF0_0000;
      j.cfg.track_len  = 8'd1;
      j.dyn.track_cnt  = '0;
      j.blocks         = 900;
      jobs.push_back(j);

      // accumulators close to the limits and a long integration
      random_job(j, "acc_wrap");
      quick_lfsr(j);
      j.cfg.track_len = 8'd40;
      j.cfg.data_len  = 8'd40;
      j.dyn.track_cnt = '0;
      j.dyn.data_cnt  = '0;
      for (int a = 0; a < NUM_ARMS * 2; a++) begin
        j.acc[a*ACC_W+:ACC_W] = (a % 2 == 0) ? 24'h7F_FFF0 : 24'h80_0010;
      end
      j.blocks = 600;
      jobs.push_back(j);

      // L5-style LFSR with the XA short cycle at 8190 chips, at the largest rate
      random_job(j, "lfsr_short");
      j.cfg.code_src     = CODE_SRC_LFSR;
      j.cfg.code_len     = 14'd10230;
      j.cfg.lfsr_a_short = 14'd8190;
      j.cfg.lfsr_b_short = '0;
      j.dyn.cnt_a        = 14'd8170;
      j.dyn.cnt_b        = 14'd9000;
      j.dyn.code_chip    = 14'd10180;
      j.rate.code_rate   = CODE_RATE_MAX;
      j.blocks           = 500;
      jobs.push_back(j);

      random_job(j, "rate_max");
      j.cfg.code_src   = CODE_SRC_LFSR;
      j.cfg.code_len   = 14'd1023;
      j.rate.code_rate = CODE_RATE_MAX;
      jobs.push_back(j);

      // large frequency words
      random_job(j, "freq_7fffffff");
      quick_lfsr(j);
      j.rate.carr_freq = 32'h7FFF_FFFF;
      jobs.push_back(j);
      j.name = "freq_80000000";
      j.rate.carr_freq = 32'h8000_0000;
      jobs.push_back(j);
      j.name = "freq_negative";
      j.rate.carr_freq = 32'hFFF0_1234;
      jobs.push_back(j);
      j.name = "freq_80000001";
      j.rate.carr_freq = 32'h8000_0001;
      jobs.push_back(j);

      // measurement index on a just-wrapped carrier phase, inside a visit
      wrap_job(j, "wrap_m1", 32'hFFFF_FFFF, 4, 32'h0000_7FCA, 150);
      jobs.push_back(j);
      wrap_job(j, "wrap_m4369", -32'sd4369, 7, 32'd30583, 190);
      jobs.push_back(j);
      wrap_job(j, "wrap_m4000", -32'sd4000, 1, 32'd4000, 230);
      jobs.push_back(j);
      wrap_job(j, "wrap_third", 32'h5555_5555, 3, 32'h0000_1234, 270);
      jobs.push_back(j);
      wrap_job(j, "wrap_fifth", 32'd858993459, 5, 32'h0000_8000, 310);
      jobs.push_back(j);
      wrap_job(j, "wrap_sixth", -32'sd715827883, 6, 32'd2, 350);
      jobs.push_back(j);
      wrap_job(j, "wrap_half", 32'h7FFF_FFFF, 2, 32'h0000_8000, 390);
      jobs.push_back(j);
      // theta + 2 w is -1 here, one cycle down
      wrap_job(j, "wrap_below", -32'sd3, 2, 32'd5, 430);
      jobs.push_back(j);

      // memory codes: a last word of one chip, across two slots
      random_job(j, "mem_skip");
      memory_job(j, 4097, 2, 5, 4085);
      j.cfg.boc_en = 1'b1;
      j.blocks     = 300;
      jobs.push_back(j);
      random_job(j, "mem_last_chip");
      memory_job(j, 4097, 7, -1, 4086);
      j.blocks = 300;
      jobs.push_back(j);
      random_job(j, "mem_5000");
      memory_job(j, 5000, 9, 11, 4080);
      j.rate.code_rate = 32'h3FFF_F000;
      j.blocks         = 700;
      jobs.push_back(j);
      random_job(j, "mem_e1");
      memory_job(j, 4092, 0, 1, 4000);
      j.cfg.boc_en  = 1'b1;
      j.cfg.sec_en  = 1'b1;
      j.sec.sec_len = 8'd25;
      j.dyn.sec_idx = 7'd3;
      j.blocks      = 500;
      jobs.push_back(j);
      random_job(j, "mem_4098");
      memory_job(j, 4098, 13, -1, 4090);
      j.rate.code_rate = 32'h3A00_0000;
      jobs.push_back(j);
      random_job(j, "mem_64");
      memory_job(j, 64, 15, 14, 20);
      j.cfg.track_len = 8'd1;
      j.dyn.track_cnt = '0;
      jobs.push_back(j);
      random_job(j, "mem_65");
      memory_job(j, 65, 4, 12, 60);
      j.cfg.track_len = 8'd1;
      j.dyn.track_cnt = '0;
      jobs.push_back(j);

      // every spacing from 1 to 16
      for (int s = 1; s <= 16; s++) begin
        random_job(j, $sformatf("spacing_%0d", s));
        quick_lfsr(j);
        j.cfg.el_spacing = SPACING_W'(s);
        j.cfg.vv_spacing = SPACING_W'(s);
        j.blocks         = 400;
        jobs.push_back(j);
      end

      for (int n = 0; n < 14; n++) begin
        random_job(j, $sformatf("random_%0d", n));
        if (n % 2 == 0) begin
          quick_lfsr(j);
        end
        jobs.push_back(j);
      end
    endtask
  endclass

  // ===========================================================================
  // Dynamic row fields, in the order of the model
  // ===========================================================================
  function automatic logic [31:0] dyn_field(input dyn_row_t d, input int f);
    case (f)
      0:       return d.blk_pos;
      1:       return d.carr_phase;
      2:       return d.carr_cycles;
      3:       return d.code_frac;
      4:       return 32'(d.code_chip);
      5:       return 32'(d.epoch_next);
      6:       return 32'(d.sec_idx);
      7:       return 32'(d.track_cnt);
      8:       return 32'(d.data_cnt);
      9:       return 32'(d.prim_cnt);
      10:      return 32'(d.track_seq);
      11:      return 32'(d.data_seq);
      12:      return 32'(d.lfsr_a);
      13:      return 32'(d.lfsr_b);
      14:      return 32'(d.lfsr_b2);
      15:      return 32'(d.cnt_a);
      16:      return 32'(d.cnt_b);
      17:      return d.dline_track;
      18:      return d.dline_data;
      19:      return d.dline_epoch;
      20:      return 32'(d.meas_code_valid);
      21:      return 32'(d.meas_chip);
      22:      return d.meas_frac;
      default: return 32'(d.meas_sec_idx);
    endcase
  endfunction

  function automatic string field_name(input int f);
    string names[NUM_FIELDS] = '{
        "blk_pos",
        "carr_phase",
        "carr_cycles",
        "code_frac",
        "code_chip",
        "epoch_next",
        "sec_idx",
        "track_cnt",
        "data_cnt",
        "prim_cnt",
        "track_seq",
        "data_seq",
        "lfsr_a",
        "lfsr_b",
        "lfsr_b2",
        "cnt_a",
        "cnt_b",
        "dline_track",
        "dline_data",
        "dline_epoch",
        "meas_code_valid",
        "meas_chip",
        "meas_frac",
        "meas_sec_idx"
    };
    return names[f];
  endfunction

endpackage
