# =============================================================================
# meas.mk : measurement unit test
# =============================================================================
MEAS_BUILD  := $(BUILD_DIR)/unit_meas
MEAS_SEEDS  := 1 2
MEAS_BUILDS := large small

# one build and one seed for a first pass over a mutant
ifdef UNIT_QUICK
MEAS_SEEDS  := 1
MEAS_BUILDS := large
endif
MEAS_COMMON := rtl/pkg/wb_pkg.sv rtl/pkg/wb_regs_pkg.sv \
               rtl/if/wb_reg_if.sv rtl/if/wb_csr_if.sv rtl/if/wb_meas_if.sv \
               rtl/common/wb_ram_1r1w.sv rtl/common/wb_blk_diff.sv rtl/meas/wb_meas.sv \
               rtl/common/wb_port_reg.sv \
               rtl/chk/wb_chk_reset.sv rtl/chk/wb_meas_chk.sv rtl/chk/wb_meas_bind.sv \
               dv/unit/meas/tb_meas.sv
MEAS_FLAGS  := --binary --timing --assert -j 0 -Wno-fatal -Wno-lint -Wno-style \
               --x-assign unique --x-initial unique --timescale 1ns/1ps \
               --top-module tb_meas

.PHONY: unit_meas

$(MEAS_BUILD)/large/Vtb_meas: $(MEAS_COMMON) dv/unit/meas/meas.mk
	@mkdir -p $(@D)
	$(VBUILD) $(MEAS_FLAGS) -GNUM_CHANNELS=64 -GNUM_BANDS=2 -Mdir $(@D) -o Vtb_meas \
	  $(MEAS_COMMON) >$(@D)/build.log 2>&1 \
	  || { cat $(@D)/build.log; echo "FAIL unit_meas_build_large"; exit 1; }

$(MEAS_BUILD)/small/Vtb_meas: $(MEAS_COMMON) dv/unit/meas/meas.mk
	@mkdir -p $(@D)
	$(VBUILD) $(MEAS_FLAGS) -GNUM_CHANNELS=16 -GNUM_BANDS=1 -Mdir $(@D) -o Vtb_meas \
	  $(MEAS_COMMON) >$(@D)/build.log 2>&1 \
	  || { cat $(@D)/build.log; echo "FAIL unit_meas_build_small"; exit 1; }

unit_meas: $(foreach b,$(MEAS_BUILDS),$(MEAS_BUILD)/$(b)/Vtb_meas)
	@status=0; for build in $(MEAS_BUILDS); do for seed in $(MEAS_SEEDS); do \
	  echo "== tb_meas $$build seed $$seed"; \
	  timeout 120 $(MEAS_BUILD)/$$build/Vtb_meas +verilator+rand+reset+2 +verilator+seed+$$seed \
	    +seed=$$seed | sed -e "s/^\(PASS\|FAIL\) \(.*\)/\1 $$build.$$seed.\2/" \
	    | tee $(MEAS_BUILD)/$$build/seed$$seed.log; \
	  [ $${PIPESTATUS[0]} -eq 0 ] || { echo "FAIL $$build.$$seed.exit"; status=1; }; \
	  ! grep -q "^FAIL" $(MEAS_BUILD)/$$build/seed$$seed.log || status=1; \
	done; done; exit $$status

# The engine records in the cycle after the scan's last write alone. unit_meas
# runs the same case among the others.
.PHONY: unit_meas_after_scan

unit_meas_after_scan: $(foreach b,$(MEAS_BUILDS),$(MEAS_BUILD)/$(b)/Vtb_meas)
	@status=0; for build in $(MEAS_BUILDS); do for seed in $(MEAS_SEEDS); do \
	  echo "== tb_meas $$build seed $$seed, engine record after the scan"; \
	  timeout 120 $(MEAS_BUILD)/$$build/Vtb_meas +verilator+rand+reset+2 +verilator+seed+$$seed \
	    +seed=$$seed +record_after_scan | sed -e "s/^\(PASS\|FAIL\) \(.*\)/\1 $$build.$$seed.\2/" \
	    | tee $(MEAS_BUILD)/$$build/after_scan$$seed.log; \
	  [ $${PIPESTATUS[0]} -eq 0 ] \
	    || { echo "FAIL $$build.$$seed.meas_record_after_scan.exit"; status=1; }; \
	  ! grep -q "^FAIL" $(MEAS_BUILD)/$$build/after_scan$$seed.log || status=1; \
	done; done; exit $$status
