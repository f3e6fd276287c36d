# =============================================================================
# probe.mk : random probe of the channel programming path
# =============================================================================
.PHONY: probe

SEEDS        ?= 50
FIRST_SEED   ?= 1000
PROBE_BUILDS ?= large small
PROBE_JOBS   ?= 2
PROBE_DIR    := $(BUILD_DIR)/probe

# One row per seed and build, run by the top-level runner. The master's idle
# cycles between transfers follow the seed.
probe: $(addprefix tb_,$(PROBE_BUILDS))
	@mkdir -p $(PROBE_DIR)
	@for seed in $$(seq $(FIRST_SEED) $$(($(FIRST_SEED) + $(SEEDS) - 1))); do \
	  for build in $(PROBE_BUILDS); do \
	    echo "probe_$${seed}_$$build $$build probe_$$seed case +adc_halfclk=9 +meas_irq" \
	      "+idle_max=$$((seed % 7))"; \
	  done; \
	done > $(PROBE_DIR)/list.txt
	@TB_LIST=$(PROBE_DIR)/list.txt TB_OUT=$(PROBE_DIR)/run TB_BUILD_DIR=$(BUILD_DIR) \
	  TB_JOBS=$(PROBE_JOBS) bash dv/tb/run_top.sh > $(PROBE_DIR)/results.txt
	@grep -v '^PASS' $(PROBE_DIR)/results.txt | grep -v 'passed,' || true
	@failed=$$(grep -c '^FAIL' $(PROBE_DIR)/results.txt); \
	  passed=$$(grep -c '^PASS' $(PROBE_DIR)/results.txt); \
	  echo "probe: $(SEEDS) seeds from $(FIRST_SEED) on $(PROBE_BUILDS), $$passed passed, $$failed failed"; \
	  test $$failed -eq 0 -a $$passed -gt 0
