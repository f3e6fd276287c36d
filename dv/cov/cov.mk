# =============================================================================
# cov.mk : line, branch, toggle and covergroup coverage of every test
# =============================================================================
COV_DIR     := $(BUILD_DIR)/cov
COV_ROOT    := $(abspath $(COV_DIR))
# longest first
COV_TARGETS := test_top unit_ingest unit_sched unit_engine unit_host unit_dump unit_loop unit_meas \
               unit_acq
COV_JOBS    ?= 3
COV_TIMEOUT ?= 1200
COV_FLAGS   := --coverage-line --coverage-user +define+WB_COVERAGE \
               $(abspath dv/cov/wb_cov_file.sv) $(abspath dv/cov/wb_cov_file.cpp)

# The top-level testbench is built without toggle coverage, because its
# toggle points make a model that took over 20 minutes to compile on three
# cores. Its toggles are counted by the unit tests only. Its compile jobs are
# held to COV_JOBS. The build jobs are also given on their own, because with
# -j alone the top-level builds were seen running make with one job per core.
COV_UNIT_FLAGS := --coverage-toggle $(COV_FLAGS)
COV_TOP_FLAGS  := $(COV_FLAGS) -j $(COV_JOBS) --build-jobs $(COV_JOBS)

.PHONY: coverage coverage_runs $(addprefix cov_,$(COV_TARGETS))

# The unit rules and run_top.sh are reused as they are. Their Verilator is a
# wrapper that adds the coverage options and the file hook, and their build
# folder is moved under build/cov, so coverage objects never mix with the
# objects of make test.
$(COV_DIR)/verilator_unit: dv/cov/cov.mk
	@mkdir -p $(@D)
	@printf '#!/bin/sh\nexec %s "$$@" %s\n' "$(VERILATOR)" "$(COV_UNIT_FLAGS)" > $@
	@chmod +x $@

$(COV_DIR)/verilator_top: dv/cov/cov.mk
	@mkdir -p $(@D)
	@printf '#!/bin/sh\nexec %s "$$@" %s\n' "$(VERILATOR)" "$(COV_TOP_FLAGS)" > $@
	@chmod +x $@

$(addprefix cov_,$(COV_TARGETS)): cov_%: $(COV_DIR)/verilator_unit $(COV_DIR)/verilator_top
	@rm -rf $(COV_DIR)/data/$* && mkdir -p $(COV_DIR)/data/$*
	@echo "== coverage run of $*"
	@WB_COV_DIR=$(COV_ROOT)/data/$* TB_BUILD_DIR=$(COV_DIR) TB_JOBS=$(COV_JOBS) \
	  TB_TIMEOUT=$(COV_TIMEOUT) $(MAKE) --no-print-directory BUILD_DIR=$(COV_DIR) \
	  UNIT_ENGINE=$(COV_DIR)/unit_engine \
	  VERILATOR=$(COV_ROOT)/verilator_$(if $(filter test_top,$*),top,unit) \
	  TB_SOURCES="$(TB_SOURCES) dv/tb/wb_tb_cover.sv" $* \
	  > $(COV_DIR)/data/$*/test.log 2>&1; echo $$? > $(COV_DIR)/data/$*/status

coverage_runs: $(addprefix cov_,$(COV_TARGETS))

# A failing test still counts its coverage, and the report lists its target.
# A testbench top without its bind in wb_cov_file.sv writes coverage.dat in
# the working folder, where the report would never read it.
coverage:
	@rm -f coverage.dat
	@$(MAKE) --no-print-directory -j$(COV_JOBS) coverage_runs
	@if [ -e coverage.dat ]; then \
	  echo "coverage: a run wrote coverage.dat, so a testbench top has no bind in dv/cov/wb_cov_file.sv"; \
	  exit 1; fi
	@$(PYTHON) dv/cov/cov_report.py --data $(COV_DIR)/data \
	  --out $(COV_DIR) $(COV_TARGETS)
