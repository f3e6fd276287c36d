wb_pkg.sv
wb_regs_pkg.sv
wb_reg_if.sv
wb_bank_word_if.sv
wb_blk_diff.sv
wb_chan_regs.sv
wb_chan_regs_formal.sv
