# =============================================================================
# sched.mk : channel scheduler unit test
# =============================================================================
SCHED_BUILD := $(BUILD_DIR)/unit_sched
SCHED_SEEDS := 1 2 3
# channel counts of the large build, then the small build at 16 channels; 12
# channels pads the selection tree
SCHED_RUNS  := 4 12 64 16small

# The optimizer pays for its compile time only in the runs of 64 channels,
# which are six times slower without it. The other runs take a few seconds.
SCHED_OPT    = $(if $(filter 64,$*),-O1,-O0)

# one size and one seed for a first pass over a mutant; 12 channels also
# exercises the padded selection tree
ifdef UNIT_QUICK
SCHED_SEEDS := 1
SCHED_RUNS  := 12
endif
SCHED_SRCS  := rtl/cfg/wb_cfg_large.sv rtl/pkg/wb_pkg.sv rtl/pkg/wb_regs_pkg.sv \
               rtl/if/wb_visit_if.sv rtl/if/wb_csr_if.sv rtl/if/wb_meas_if.sv rtl/if/wb_reg_if.sv \
               rtl/if/wb_bank_if.sv rtl/if/wb_bank_word_if.sv rtl/if/wb_loop_req_if.sv \
               rtl/common/wb_ram_sp.sv rtl/common/wb_ram_1r1w.sv rtl/common/wb_blk_diff.sv \
               dv/unit/ingest/wb_macro_models.sv \
               rtl/sched/wb_sched_status.sv rtl/sched/wb_sched_select.sv \
               rtl/common/wb_port_reg.sv \
               rtl/sched/wb_state_access.sv rtl/sched/wb_state_bank.sv rtl/sched/wb_state_banks.sv \
               rtl/sched/wb_sched_visit.sv rtl/sched/wb_chan_regs.sv rtl/sched/wb_sched_core.sv \
               rtl/sched/wb_sched.sv \
               rtl/chk/wb_chk_reset.sv rtl/chk/wb_sched_chk.sv rtl/chk/wb_sched_bind.sv \
               dv/unit/sched/tb_sched.sv

# The banks are built from the macro models, whose read data is unknown in
# every cycle without a read, so a stale read shows up as X.
SCHED_VFLAGS := --binary --timing --assert -j 0 -Wno-fatal -Wno-lint -Wno-style -Wno-TIMESCALEMOD \
                --x-assign unique --x-initial unique +define+WB_RAM_MACROS --top-module tb_sched

# channel page registers alone, large and small build
CHAN_REGS_RUNS := 64 16small
CHAN_REGS_SRCS := rtl/pkg/wb_pkg.sv rtl/pkg/wb_regs_pkg.sv rtl/if/wb_reg_if.sv \
                  rtl/if/wb_bank_word_if.sv rtl/common/wb_blk_diff.sv rtl/sched/wb_chan_regs.sv \
                  dv/unit/sched/tb_chan_regs.sv
CHAN_REGS_VFLAGS := --binary --timing --assert -j 2 -Wno-fatal -Wno-lint -Wno-style -Wno-TIMESCALEMOD \
                    --x-assign unique --x-initial unique --top-module tb_chan_regs

.PHONY: unit_sched

$(SCHED_BUILD)/chan_regs_%/Vtb_chan_regs: $(CHAN_REGS_SRCS) dv/unit/sched/sched.mk
	@mkdir -p $(SCHED_BUILD)/chan_regs_$*
	@echo "== build tb_chan_regs $*"
	@$(VBUILD) -- $(CHAN_REGS_VFLAGS) $(if $(findstring small,$*),-GNUM_ARMS=3 -GNUM_BANDS=1 -GCODE_SLOTS=16,) \
	  -GNUM_CHANNELS=$(subst small,,$*) -Mdir $(SCHED_BUILD)/chan_regs_$* -o Vtb_chan_regs $(CHAN_REGS_SRCS) \
	  >$(SCHED_BUILD)/chan_regs_$*/build.log 2>&1 \
	  || { cat $(SCHED_BUILD)/chan_regs_$*/build.log; echo "FAIL unit_chan_regs_build_$*"; exit 1; }

$(SCHED_BUILD)/%/Vtb_sched: $(SCHED_SRCS) dv/unit/sched/sched.mk
	@mkdir -p $(SCHED_BUILD)/$*
	@echo "== build tb_sched $*"
	@$(VBUILD) --opt $(SCHED_OPT) -- $(SCHED_VFLAGS) $(if $(findstring small,$*),-GNUM_ARMS=3 -GNUM_BANDS=1 -GCODE_SLOTS=16,) \
	  -GNUM_CHANNELS=$(subst small,,$*) -Mdir $(SCHED_BUILD)/$* -o Vtb_sched $(SCHED_SRCS) \
	  >$(SCHED_BUILD)/$*/build.log 2>&1 \
	  || { cat $(SCHED_BUILD)/$*/build.log; echo "FAIL unit_sched_build_$*"; exit 1; }

SCHED_BINS     := $(foreach n,$(SCHED_RUNS),$(SCHED_BUILD)/$(n)/Vtb_sched)
CHAN_REGS_BINS := $(foreach n,$(CHAN_REGS_RUNS),$(SCHED_BUILD)/chan_regs_$(n)/Vtb_chan_regs)

# A first pass builds the scheduler only after the channel registers have
# passed, so a mutant that they catch does not wait for the larger build.
ifdef UNIT_QUICK
SCHED_PREREQS  := $(CHAN_REGS_BINS)
SCHED_LATE     = [ $$status -eq 0 ] || exit 1; $(MAKE) --no-print-directory $(SCHED_BINS) || exit 1;
else
SCHED_PREREQS  := $(SCHED_BINS) $(CHAN_REGS_BINS)
SCHED_LATE     =
endif

unit_sched: $(SCHED_PREREQS)
	@status=0; for n in $(CHAN_REGS_RUNS); do \
	  log=$(SCHED_BUILD)/chan_regs_$$n/seed1.log; echo "== tb_chan_regs $$n"; \
	  $(SCHED_BUILD)/chan_regs_$$n/Vtb_chan_regs +verilator+rand+reset+2 +verilator+seed+1 +seed=1 \
	    >$$log 2>&1; rc=$$?; grep "^   \|^ERROR" $$log | head -20; \
	  sed -n "s#^CASE \([a-z_]*\) \(PASS\|FAIL\)#\2 \1/$$n#p" $$log; \
	  if [ $$rc -ne 0 ] || ! grep -q "^PASS tb_chan_regs" $$log \
	      || grep -q "^CASE [a-z_]* FAIL" $$log; then \
	    status=1; echo "FAIL chan_regs_$$n"; else echo "PASS chan_regs_$$n"; fi; \
	  log=$(SCHED_BUILD)/chan_regs_$$n/far_edge.log; echo "== tb_chan_regs $$n far edge"; \
	  $(SCHED_BUILD)/chan_regs_$$n/Vtb_chan_regs +verilator+rand+reset+2 +verilator+seed+1 +seed=1 \
	    +far_edge >$$log 2>&1; rc=$$?; grep "^   \|^ERROR" $$log | head -20; \
	  if [ $$rc -eq 0 ] && grep -q "^CASE chan_regs_target_far_edge PASS" $$log; then \
	    echo "PASS chan_regs_target_far_edge/$$n"; \
	  else status=1; echo "FAIL chan_regs_target_far_edge/$$n"; fi; \
	done; \
	$(SCHED_LATE) \
	for n in $(SCHED_RUNS); do for seed in $(SCHED_SEEDS); do \
	  echo "== tb_sched $$n channels seed $$seed"; \
	  $(SCHED_BUILD)/$$n/Vtb_sched +verilator+rand+reset+2 +verilator+seed+$$seed +seed=$$seed \
	    >$(SCHED_BUILD)/$$n/seed$$seed.log 2>&1; rc=$$?; grep "^   \|^ERROR" $(SCHED_BUILD)/$$n/seed$$seed.log | head -20; \
	  sed -n "s#^CASE \([a-z_]*\) \(PASS\|FAIL\)#\2 \1/$$n/seed$$seed#p" $(SCHED_BUILD)/$$n/seed$$seed.log; \
	  if [ $$rc -ne 0 ] || ! grep -q "^PASS tb_sched" $(SCHED_BUILD)/$$n/seed$$seed.log \
	      || grep -q "^CASE [a-z_]* FAIL" $(SCHED_BUILD)/$$n/seed$$seed.log; then \
	    status=1; echo "FAIL sched_$${n}_seed$$seed"; else echo "PASS sched_$${n}_seed$$seed"; fi; \
	done; done; exit $$status
