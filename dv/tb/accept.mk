# =============================================================================
# accept.mk : real-time acceptance run over 100 ms of samples
# =============================================================================
.PHONY: accept

ACCEPT_DIR     := $(BUILD_DIR)/accept
ACCEPT_CASE    := accept_100ms
ACCEPT_ARGS    := +replicate=8 +max_lag=256 +meas_irq +max_cycles=80000000
ACCEPT_TIMEOUT ?= 43200

# Outside CI, about an hour of simulation on one core. The testbench runs
# from a copy, so that a rebuild during the run leaves it alone. The
# wait-state bounds are taken from run_top.sh, so that both runs read them
# from the specification in the same way.
accept: tb_large
	@mkdir -p $(ACCEPT_DIR)/run
	@echo "== model case $(ACCEPT_CASE)"
	@PYTHONPATH=dv/model $(PYTHON) -m wbmodel.gen $(ACCEPT_CASE) --build large \
	  --out $(ACCEPT_DIR) > $(ACCEPT_DIR)/model.log 2>&1 \
	  || (tail -20 $(ACCEPT_DIR)/model.log; exit 1)
	@echo "== run $(ACCEPT_CASE), log in $(ACCEPT_DIR)/run/log"
	@cp $(BUILD_DIR)/tb_large/obj/Vtb_top $(ACCEPT_DIR)/Vtb_top
	@bound_table=$$(sed -n "/^bound_table=/,/^' doc/p" dv/tb/run_top.sh); \
	  eval "$$bound_table"; \
	  eval "$$(sed -n '/^bounds_for() {/,/^}/p' dv/tb/run_top.sh)"; \
	  start=$$SECONDS; \
	  timeout $(ACCEPT_TIMEOUT) $(ACCEPT_DIR)/Vtb_top +test=accept \
	    +case=$(ACCEPT_DIR)/$(ACCEPT_CASE) +run_dir=$(ACCEPT_DIR)/run \
	    +verilator+rand+reset+2 +verilator+seed+1 +verilator+error+limit+1000 \
	    $$(bounds_for large) $(ACCEPT_ARGS) > $(ACCEPT_DIR)/run/log 2>&1; \
	  code=$$?; \
	  echo "wall time $$((SECONDS - start)) s, exit code $$code" >> $(ACCEPT_DIR)/run/log; \
	  grep -E "TB:|TB RESULT|TB ERROR|wall time" $(ACCEPT_DIR)/run/log | tail -30; \
	  grep -q "^TB RESULT: PASS" $(ACCEPT_DIR)/run/log && [ $$code -eq 0 ]
