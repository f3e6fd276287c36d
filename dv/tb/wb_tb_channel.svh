// =============================================================================
// wb_tb_channel.svh : channel rows written by the testbench itself
// =============================================================================
class wb_tb_channel;
  cfg_row_t    cfg;
  rate_row_t   rate;
  dyn_row_t    dyn;
  shadow_row_t shadow;
  loop_row_t   loop;
  sec_row_t    sec;

  // A plain LFSR channel that passes every enable check. The values are not
  // meant to track anything.
  function new();
    cfg              = '0;
    cfg.code_len     = 14'd1023;
    cfg.code_src     = CODE_SRC_LFSR;
    cfg.lfsr_a_taps  = 14'h0204;
    cfg.lfsr_a_out   = 14'h0200;
    cfg.lfsr_a_init  = 14'h03ff;
    cfg.lfsr_b_taps  = 14'h03a6;
    cfg.lfsr_b_out   = 14'h0022;
    cfg.lfsr_b_init  = 14'h03ff;
    cfg.el_spacing   = 5'd4;
    cfg.vv_spacing   = 5'd8;
    cfg.track_len    = 8'd1;
    cfg.data_len     = 8'd1;
    rate             = '0;
    rate.carr_freq   = 32'h0B60_B60B;
    rate.code_rate   = 32'h05D1_745D;
    rate.band        = BAND_L1;
    dyn              = '0;
    shadow           = '0;
    shadow.code_rate = rate.code_rate;
    loop             = '0;
    sec              = '0;
  endfunction

  task automatic write(wb_tb_ahb_master master, int channel);
    bit [DYN_WORDS*32-1:0] dyn_bits = '0;
    dyn_bits[DYN_ROW_W-1:0] = dyn;
    write_row(master, channel, PAGE_CFG, 1024'(cfg), CFG_ROW_W);
    write_row(master, channel, PAGE_RATE, 1024'(rate), RATE_ROW_W);
    write_row(master, channel, PAGE_DYN, 1024'(dyn_bits), DYN_BITS);
    write_row(master, channel, PAGE_SHADOW, 1024'(shadow), SHADOW_ROW_W);
    write_row(master, channel, PAGE_LOOP, 1024'(loop), LOOP_ROW_W);
    write_row(master, channel, PAGE_SEC, 1024'(sec), SEC_ROW_W);
  endtask
endclass
