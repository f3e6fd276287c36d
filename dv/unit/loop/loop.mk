# =============================================================================
# loop.mk : loop assist unit test
# =============================================================================
LOOP_BUILD  := $(BUILD_DIR)/unit_loop
LOOP_SEEDS  := 1 2
LOOP_BUILDS := large small
# the first updates of the make loop_jitter run, replayed on the small build
LOOP_REPLAY := small
LOOP_REPLAY_UPDATES := 250

# one build and one seed for a first pass over a mutant
ifdef UNIT_QUICK
LOOP_SEEDS  := 1
LOOP_BUILDS := large
LOOP_REPLAY :=
endif
LOOP_SRCS   := rtl/pkg/wb_pkg.sv \
               rtl/if/wb_loop_req_if.sv rtl/if/wb_bank_if.sv rtl/if/wb_rec_rd_if.sv \
               rtl/common/wb_ram_1r1w.sv rtl/common/wb_add_split.sv \
               rtl/loop/wb_loop_pkg.sv rtl/loop/wb_loop_queue.sv rtl/loop/wb_loop_cordic.sv rtl/loop/wb_loop_mul.sv \
               rtl/loop/wb_loop_sum.sv rtl/loop/wb_loop_filter.sv rtl/loop/wb_loop_core.sv rtl/loop/wb_loop_assist.sv \
               rtl/chk/wb_chk_reset.sv rtl/chk/wb_loop_chk.sv rtl/chk/wb_loop_bind.sv \
               dv/unit/ingest/wb_macro_models.sv dv/unit/loop/tb_loop.sv
LOOP_FLAGS  := --binary --timing --assert -j 0 -Wno-fatal -Wno-lint -Wno-style \
               --x-assign unique --x-initial unique --timescale 1ns/1ps +define+WB_RAM_MACROS \
               --top-module tb_loop
LOOP_PARAMS_large := -GNUM_CHANNELS=64 -GNUM_ARMS=6 -GNUM_BANDS=2
LOOP_PARAMS_small := -GNUM_CHANNELS=16 -GNUM_ARMS=3 -GNUM_BANDS=1

.PHONY: unit_loop

$(LOOP_BUILD)/%/Vtb_loop: $(LOOP_SRCS) dv/unit/loop/loop.mk
	@mkdir -p $(@D)
	@echo "== build tb_loop $*"
	@$(VBUILD) $(LOOP_FLAGS) $(LOOP_PARAMS_$*) -Mdir $(@D) -o Vtb_loop $(LOOP_SRCS) \
	  >$(@D)/build.log 2>&1 \
	  || { cat $(@D)/build.log; echo "FAIL unit_loop_build_$*"; exit 1; }

# The vectors come from the reference model on every run, so a missing or
# failing generator fails the target.
unit_loop: $(foreach b,$(LOOP_BUILDS),$(LOOP_BUILD)/$(b)/Vtb_loop)
	@status=0; for build in $(LOOP_BUILDS); do for seed in $(LOOP_SEEDS); do \
	  vec=$(LOOP_BUILD)/$$build/seed$$seed.vec; \
	  echo "== tb_loop $$build seed $$seed"; \
	  if ! PYTHONPATH=dv/model $(PYTHON) -m wbmodel.loopvec --build $$build --seed $$seed \
	      --out $$vec >$(LOOP_BUILD)/$$build/gen$$seed.log 2>&1; then \
	    tail -5 $(LOOP_BUILD)/$$build/gen$$seed.log; \
	    echo "FAIL $$build.$$seed.vectors"; status=1; continue; fi; \
	  $(LOOP_BUILD)/$$build/Vtb_loop +verilator+rand+reset+2 +verilator+seed+$$seed +seed=$$seed \
	    +vec=$$vec >$(LOOP_BUILD)/$$build/seed$$seed.log 2>&1; rc=$$?; \
	  grep "^   \|^--\|^ERROR" $(LOOP_BUILD)/$$build/seed$$seed.log | head -30; \
	  sed -n "s/^\(PASS\|FAIL\) \(.*\)/\1 $$build.$$seed.\2/p" $(LOOP_BUILD)/$$build/seed$$seed.log; \
	  if [ $$rc -ne 0 ] || grep -q "^FAIL" $(LOOP_BUILD)/$$build/seed$$seed.log \
	      || ! grep -q "^PASS loop_vectors" $(LOOP_BUILD)/$$build/seed$$seed.log; then \
	    status=1; echo "FAIL $$build.$$seed.exit"; fi; \
	done; done; \
	for build in $(LOOP_REPLAY); do \
	  vec=$(LOOP_BUILD)/$$build/replay.vec; log=$(LOOP_BUILD)/$$build/replay.log; \
	  echo "== tb_loop $$build replay of $(LOOP_REPLAY_UPDATES) loop_jitter updates"; \
	  if ! PYTHONPATH=dv/model $(PYTHON) -m wbmodel.jitter --updates $(LOOP_REPLAY_UPDATES) \
	      --replay $$vec >$(LOOP_BUILD)/$$build/replay_gen.log 2>&1; then \
	    tail -5 $(LOOP_BUILD)/$$build/replay_gen.log; \
	    echo "FAIL $$build.replay.vectors"; status=1; continue; fi; \
	  $(LOOP_BUILD)/$$build/Vtb_loop +verilator+rand+reset+2 +verilator+seed+1 +seed=1 +replay \
	    +vec=$$vec >$$log 2>&1; rc=$$?; \
	  grep "^   \|^ERROR" $$log | head -10; \
	  sed -n "s/^\(PASS\|FAIL\) \(.*\)/\1 $$build.replay.\2/p" $$log; \
	  if [ $$rc -ne 0 ] || grep -q "^FAIL" $$log || ! grep -q "^PASS loop_replay" $$log; then \
	    status=1; echo "FAIL $$build.replay.exit"; fi; \
	done; exit $$status
