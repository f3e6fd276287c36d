# =============================================================================
# acq.mk : acquisition unit test
# =============================================================================
ACQ_BUILD  := $(BUILD_DIR)/unit_acq
ACQ_SEEDS  := 1
ACQ_BUILDS := large small
ACQ_VECGEN := PYTHONPATH=dv/model $(PYTHON) -m wbmodel.acqvec
ACQ_OPT    := -O1

# the large build alone for a first pass over a mutant
ifdef UNIT_QUICK
ACQ_BUILDS := large
endif

# The small build shares the datapath, so it skips the long searches that the
# large build runs and keeps the refusals, codes and bounds.
ACQ_SMALL_SKIP := max_sum two_satellites noise_only midway peak_last_hyp peak_first_bin \
                  peak_last_bin lfsr_short_cycle data_lfsr

ACQ_SRCS   := rtl/pkg/wb_pkg.sv rtl/pkg/wb_regs_pkg.sv rtl/acq/wb_acq_pkg.sv \
              rtl/if/wb_reg_if.sv rtl/if/wb_csr_if.sv rtl/if/wb_snap_if.sv rtl/if/wb_coderam_if.sv \
              rtl/common/wb_ram_sp.sv rtl/common/wb_blk_diff.sv rtl/common/wb_port_reg.sv \
              rtl/acq/wb_acq_regs.sv rtl/acq/wb_acq_capture.sv rtl/acq/wb_acq_code_fill.sv \
              rtl/acq/wb_acq_phase.sv rtl/acq/wb_acq_seq.sv rtl/acq/wb_acq_lead.sv rtl/acq/wb_acq_replica.sv \
              rtl/acq/wb_acq_mix.sv rtl/acq/wb_acq_corr.sv rtl/acq/wb_acq_power.sv \
              rtl/acq/wb_acq_peak.sv rtl/acq/wb_acq.sv rtl/engine/wb_code_ram.sv \
              rtl/chk/wb_chk_reset.sv rtl/chk/wb_acq_chk.sv rtl/chk/wb_acq_bind.sv rtl/chk/wb_code_ram_chk.sv \
              dv/unit/ingest/wb_macro_models.sv dv/unit/acq/tb_acq.sv
ACQ_FLAGS  := --binary --timing --assert -j 2 -Wno-fatal -Wno-lint -Wno-style \
              --x-assign unique --x-initial unique --timescale 1ns/1ps +define+WB_RAM_MACROS \
              --top-module tb_acq

.PHONY: unit_acq unit_acq_full

$(ACQ_BUILD)/large/Vtb_acq: $(ACQ_SRCS) dv/unit/acq/acq.mk
	@mkdir -p $(@D)
	$(VBUILD) --opt $(ACQ_OPT) -- $(ACQ_FLAGS) -GNUM_BANDS=2 -GCODE_SLOTS=36 -Mdir $(@D) -o Vtb_acq \
	  $(ACQ_SRCS) >$(@D)/build.log 2>&1 \
	  || { cat $(@D)/build.log; echo "FAIL unit_acq_build_large"; exit 1; }

$(ACQ_BUILD)/small/Vtb_acq: $(ACQ_SRCS) dv/unit/acq/acq.mk
	@mkdir -p $(@D)
	$(VBUILD) --opt $(ACQ_OPT) -- $(ACQ_FLAGS) -GNUM_BANDS=1 -GCODE_SLOTS=16 -Mdir $(@D) -o Vtb_acq \
	  $(ACQ_SRCS) >$(@D)/build.log 2>&1 \
	  || { cat $(@D)/build.log; echo "FAIL unit_acq_build_small"; exit 1; }

# Vectors come from the reference model. A missing or failing generator fails
# the target.
$(ACQ_BUILD)/%/cases.txt: $(wildcard dv/model/wbmodel/*.py) dv/unit/acq/acq.mk
	@rm -rf $(@D)/vec && mkdir -p $(@D)/vec
	@$(ACQ_VECGEN) --build $* --out $(@D)/vec --list >$(@D)/names.txt 2>&1 \
	  || { cat $(@D)/names.txt; echo "FAIL unit_acq_vectors_$*"; exit 1; }
	@if [ "$*" = small ]; then printf "%s\n" $(ACQ_SMALL_SKIP) | grep -vxF -f - $(@D)/names.txt \
	  >$(@D)/run.txt; else cp $(@D)/names.txt $(@D)/run.txt; fi
	@$(ACQ_VECGEN) --build $* --out $(@D)/vec $$(cat $(@D)/run.txt) >$(@D)/vecgen.log 2>&1 \
	  || { cat $(@D)/vecgen.log; echo "FAIL unit_acq_vectors_$*"; exit 1; }
	@awk -v d=$(@D)/vec '{print $$1, d "/" $$1}' $(@D)/run.txt >$@

unit_acq: $(foreach b,$(ACQ_BUILDS),$(ACQ_BUILD)/$(b)/Vtb_acq $(ACQ_BUILD)/$(b)/cases.txt)
	@status=0; for build in $(ACQ_BUILDS); do for seed in $(ACQ_SEEDS); do \
	  echo "== tb_acq $$build seed $$seed"; \
	  $(ACQ_BUILD)/$$build/Vtb_acq +verilator+rand+reset+2 +verilator+seed+$$seed +seed=$$seed \
	    +cases=$(ACQ_BUILD)/$$build/cases.txt $$([ $$build = small ] && echo +vectors_only) \
	    | sed -e "s/^\(PASS\|FAIL\) \(.*\)/\1 $$build.$$seed.\2/" \
	    | tee $(ACQ_BUILD)/$$build/seed$$seed.log; \
	  [ $${PIPESTATUS[0]} -eq 0 ] || { echo "FAIL $$build.$$seed.exit"; status=1; }; \
	  ! grep -q "^FAIL" $(ACQ_BUILD)/$$build/seed$$seed.log || status=1; \
	done; done; exit $$status

# The full L1 C/A grid runs about 15 million cycles, so it stays outside CI.
$(ACQ_BUILD)/full/cases.txt: $(wildcard dv/model/wbmodel/*.py) dv/unit/acq/acq.mk
	@rm -rf $(@D)/vec && mkdir -p $(@D)/vec
	@$(ACQ_VECGEN) --build large --full --out $(@D)/vec >$(@D)/vecgen.log 2>&1 \
	  || { cat $(@D)/vecgen.log; echo "FAIL unit_acq_vectors_full"; exit 1; }
	@echo "full_l1ca $(@D)/vec/full_l1ca" >$@

unit_acq_full: $(ACQ_BUILD)/large/Vtb_acq $(ACQ_BUILD)/full/cases.txt
	@$(ACQ_BUILD)/large/Vtb_acq +verilator+rand+reset+2 +verilator+seed+1 +seed=1 \
	  +cases=$(ACQ_BUILD)/full/cases.txt +vectors_only +limit=40000000 \
	  | sed -e "s/^\(PASS\|FAIL\) \(.*\)/\1 large.1.\2/" | tee $(ACQ_BUILD)/full/run.log; \
	  [ $${PIPESTATUS[0]} -eq 0 ] && ! grep -q "^FAIL" $(ACQ_BUILD)/full/run.log
