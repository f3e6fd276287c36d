# =============================================================================
# probe.mk : random probe of the channel programming path
# =============================================================================
.PHONY: probe

SEEDS        ?= 200
FIRST_SEED   ?= 1000
PROBE_BUILDS ?= large small
PROBE_JOBS   ?= 2
PROBE_DIR    ?= $(BUILD_DIR)/probe

# One row per seed and build, run by the top-level runner. The master's idle
# cycles between transfers follow the seed. The rows are dealt to PROBE_JOBS
# runners of one job each, so that the model cases of one runner are made
# while another simulates. Row n of seed s goes to runner (s + n) mod
# PROBE_JOBS, which gives every runner both builds at any runner count.
probe: $(addprefix tb_,$(PROBE_BUILDS))
	@rm -rf $(PROBE_DIR)
	@mkdir -p $(PROBE_DIR)
	@for seed in $$(seq $(FIRST_SEED) $$(($(FIRST_SEED) + $(SEEDS) - 1))); do \
	  for build in $(PROBE_BUILDS); do \
	    echo "probe_$${seed}_$$build $$build probe_$$seed case +adc_halfclk=9 +meas_irq" \
	      "+idle_max=$$((seed % 7))"; \
	  done; \
	done > $(PROBE_DIR)/list.txt
	@start=$$(date +%s); \
	for runner in $$(seq 0 $$(($(PROBE_JOBS) - 1))); do \
	  awk -v runners=$(PROBE_JOBS) -v runner=$$runner -v builds=$(words $(PROBE_BUILDS)) \
	    '(int((NR - 1) / builds) + (NR - 1) % builds) % runners == runner' $(PROBE_DIR)/list.txt \
	    > $(PROBE_DIR)/list_$$runner.txt; \
	  TB_LIST=$(PROBE_DIR)/list_$$runner.txt TB_OUT=$(PROBE_DIR)/run \
	    TB_BUILD_DIR=$(BUILD_DIR) TB_JOBS=1 bash dv/tb/run_top.sh \
	    > $(PROBE_DIR)/results_$$runner.txt 2>&1 & \
	done; \
	wait; \
	echo $$(($$(date +%s) - start)) > $(PROBE_DIR)/seconds.txt
	@cat $(PROBE_DIR)/results_*.txt | grep -E '^(PASS|FAIL) ' | sort -k2 > $(PROBE_DIR)/results.txt
	@cat $(PROBE_DIR)/results_*.txt | grep -v -E '^(PASS|FAIL) |passed,' || true
	@grep -v '^PASS' $(PROBE_DIR)/results.txt || true
	@without=$$(cat $(PROBE_DIR)/run/*/log | grep -c -E ': inside[0-9]+ took outcome 0$$'); \
	  with=$$(cat $(PROBE_DIR)/run/*/log | grep -c -E ': inside[0-9]+ took outcome 1$$'); \
	  echo "probe: DISABLEs in the visit of a dump, $$without without the dump, $$with with it"
	@failed=$$(grep -c '^FAIL' $(PROBE_DIR)/results.txt); \
	  passed=$$(grep -c '^PASS' $(PROBE_DIR)/results.txt); \
	  echo "probe: $(SEEDS) seeds from $(FIRST_SEED) on $(PROBE_BUILDS), $$passed passed," \
	    "$$failed failed, $$(cat $(PROBE_DIR)/seconds.txt) s"; \
	  test $$failed -eq 0 -a $$passed -eq $$(grep -c . $(PROBE_DIR)/list.txt)
