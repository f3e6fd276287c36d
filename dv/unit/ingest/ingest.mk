# =============================================================================
# ingest.mk : sample ingest unit test
# =============================================================================
INGEST_BUILD := $(BUILD_DIR)/unit_ingest
INGEST_SEEDS := 1 2

# one seed for a first pass over a mutant
ifdef UNIT_QUICK
INGEST_SEEDS := 1
endif
INGEST_SRCS  := rtl/cfg/wb_cfg_large.sv rtl/pkg/wb_pkg.sv \
                rtl/if/wb_csr_if.sv rtl/if/wb_ring_rd_if.sv rtl/if/wb_snap_if.sv \
                rtl/common/wb_sync_2ff.sv rtl/common/wb_rst_sync.sv \
                rtl/common/wb_port_reg.sv \
                rtl/common/wb_ram_1r1w.sv rtl/common/wb_regfile_2clk.sv \
                rtl/ingest/wb_async_fifo.sv rtl/ingest/wb_adc_capture.sv \
                rtl/ingest/wb_sample_fmt.sv rtl/ingest/wb_sample_ring.sv \
                rtl/ingest/wb_ingest.sv \
                rtl/chk/wb_chk_reset.sv rtl/chk/wb_async_fifo_chk.sv rtl/chk/wb_ingest_chk.sv rtl/chk/wb_ingest_bind.sv \
                dv/unit/ingest/wb_macro_models.sv dv/unit/ingest/tb_ingest.sv

.PHONY: unit_ingest

# The ring is built from the macro models, so the row mapping is what runs.
$(INGEST_BUILD)/Vtb_ingest: $(INGEST_SRCS) dv/unit/ingest/ingest.mk
	@mkdir -p $(INGEST_BUILD)
	$(VBUILD) --binary --timing --assert -j 0 -Wno-fatal -Wno-lint -Wno-style \
	  --x-assign unique --x-initial unique +define+WB_RAM_MACROS \
	  --top-module tb_ingest -Mdir $(INGEST_BUILD) -o Vtb_ingest $(INGEST_SRCS) >$(INGEST_BUILD)/build.log 2>&1 \
	  || { cat $(INGEST_BUILD)/build.log; echo "FAIL unit_ingest_build"; exit 1; }

unit_ingest: $(INGEST_BUILD)/Vtb_ingest
	@status=0; $(INGEST_BUILD)/Vtb_ram | tee $(INGEST_BUILD)/ram.log; \
	[ $${PIPESTATUS[0]} -eq 0 ] && ! grep -q "^FAIL" $(INGEST_BUILD)/ram.log || status=1; \
	for seed in $(INGEST_SEEDS); do \
	  echo "== tb_ingest seed $$seed"; \
	  $(INGEST_BUILD)/Vtb_ingest +verilator+rand+reset+2 +verilator+seed+$$seed +seed=$$seed \
	    | tee $(INGEST_BUILD)/seed$$seed.log; \
	  [ $${PIPESTATUS[0]} -eq 0 ] && ! grep -q "^FAIL" $(INGEST_BUILD)/seed$$seed.log || status=1; \
	done; exit $$status

RAM_SRCS := rtl/common/wb_ram_sp.sv rtl/common/wb_ram_1r1w.sv \
            dv/unit/ingest/wb_macro_models.sv dv/unit/ingest/tb_ram.sv

$(INGEST_BUILD)/Vtb_ram: $(RAM_SRCS) dv/unit/ingest/ingest.mk
	@mkdir -p $(INGEST_BUILD)/ram
	$(VBUILD) --binary --timing --assert -j 0 -Wno-fatal -Wno-lint -Wno-style \
	  +define+WB_RAM_MACROS --top-module tb_ram -Mdir $(INGEST_BUILD)/ram -o ../Vtb_ram \
	  $(RAM_SRCS) >$(INGEST_BUILD)/ram_build.log 2>&1 \
	  || { cat $(INGEST_BUILD)/ram_build.log; echo "FAIL ram_tiling_build"; exit 1; }

unit_ingest: $(INGEST_BUILD)/Vtb_ram
