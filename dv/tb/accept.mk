# =============================================================================
# accept.mk : real-time acceptance run and long pull-in run
# =============================================================================
.PHONY: accept pull_in

ACCEPT_DIR     := $(BUILD_DIR)/accept
ACCEPT_CASE    := accept_100ms
ACCEPT_ARGS    := +replicate=8 +max_lag=256 +meas_irq +max_cycles=80000000
ACCEPT_TIMEOUT ?= 43200

PULL_IN_DIR    := $(BUILD_DIR)/pull_in
PULL_IN_CASE   := loop_pull_in_300ms
PULL_IN_ARGS   := +adc_halfclk=4 +max_cycles=40000000

# $(1) folder, $(2) case, $(3) arguments. The testbench runs from a copy, so
# that a rebuild during the run leaves it alone. The wait-state bounds are
# taken from run_top.sh, so that both runs read them from the specification
# in the same way.
define long_run
	@mkdir -p $(1)/run
	@echo "== model case $(2)"
	@PYTHONPATH=dv/model $(PYTHON) -m wbmodel.gen $(2) --build large \
	  --out $(1) > $(1)/model.log 2>&1 \
	  || (tail -20 $(1)/model.log; exit 1)
	@echo "== run $(2), log in $(1)/run/log"
	@cp $(BUILD_DIR)/tb_large/obj/Vtb_top $(1)/Vtb_top
	@bound_table=$$(sed -n "/^bound_table=/,/^' doc/p" dv/tb/run_top.sh); \
	  eval "$$bound_table"; \
	  eval "$$(sed -n '/^bounds_for() {/,/^}/p' dv/tb/run_top.sh)"; \
	  start=$$SECONDS; \
	  timeout $(ACCEPT_TIMEOUT) $(1)/Vtb_top +test=accept \
	    +case=$(1)/$(2) +run_dir=$(1)/run \
	    +verilator+rand+reset+2 +verilator+seed+1 +verilator+error+limit+1000 \
	    $$(bounds_for large) $(3) > $(1)/run/log 2>&1; \
	  code=$$?; \
	  echo "wall time $$((SECONDS - start)) s, exit code $$code" >> $(1)/run/log; \
	  grep -E "TB:|TB RESULT|TB ERROR|wall time" $(1)/run/log | tail -30; \
	  grep -q "^TB RESULT: PASS" $(1)/run/log && [ $$code -eq 0 ]
endef

# Outside CI, about 45 minutes of simulation on one core.
accept: tb_large
	$(call long_run,$(ACCEPT_DIR),$(ACCEPT_CASE),$(ACCEPT_ARGS))

# Outside CI: one C/A channel pulling in 50 Hz, lock checked after 300 ms.
# The prompt angles of the PLL's transient are checked from the run's records.
pull_in: tb_large
	$(call long_run,$(PULL_IN_DIR),$(PULL_IN_CASE),$(PULL_IN_ARGS))
	@PYTHONPATH=dv/model $(PYTHON) -m wbmodel.transient $(PULL_IN_DIR)/$(PULL_IN_CASE) \
	  $(PULL_IN_DIR)/run/records.txt --build large
