# =============================================================================
# loop.mk : loop jitter with its replay on the RTL, acquisition detection
# =============================================================================
.PHONY: loop_jitter acq_detect

LOOP_JITTER_DIR := $(BUILD_DIR)/loop_jitter

# Outside CI: about 6,000 dumps of the bit-exact channel and loop, then every
# loop update of the run replayed on the loop assist of the small build.
loop_jitter: $(LOOP_BUILD)/small/Vtb_loop
	@mkdir -p $(LOOP_JITTER_DIR)
	@PYTHONPATH=dv/model $(PYTHON) -m wbmodel.jitter --seconds 6 \
	  --replay $(LOOP_JITTER_DIR)/replay.vec > $(LOOP_JITTER_DIR)/jitter.log 2>&1; \
	  model=$$?; cat $(LOOP_JITTER_DIR)/jitter.log; \
	  $(LOOP_BUILD)/small/Vtb_loop +verilator+rand+reset+2 +verilator+seed+1 +seed=1 +replay \
	    +vec=$(LOOP_JITTER_DIR)/replay.vec > $(LOOP_JITTER_DIR)/replay.log 2>&1; rc=$$?; \
	  grep "^   \|^ERROR\|^-- \|loop_replay" $(LOOP_JITTER_DIR)/replay.log | head -30; \
	  [ $$model -eq 0 ] && [ $$rc -eq 0 ] && grep -q "^PASS loop_replay" $(LOOP_JITTER_DIR)/replay.log

# Outside CI: detection and false-alarm rates of the model on the grid of
# the first acq_l1ca search, about a minute.
acq_detect:
	@PYTHONPATH=dv/model $(PYTHON) -m wbmodel.cases_acq --detect --seeds 100
