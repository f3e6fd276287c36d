# =============================================================================
# Makefile : lint, test, elaboration, proofs, models and synthesis
# =============================================================================
SHELL      := /bin/bash
BUILDS     := large large32 small
BUILD_DIR  := build
VERILATOR  ?= verilator
SLANG      ?= slang
YOSYS      ?= yosys
PYTHON     ?= python3
VBUILD     := $(PYTHON) dv/vbuild.py --verilator $(VERILATOR)
export TMPDIR ?= /tmp

.PHONY: all lint elab test model formal synth pnr pnr-check lint-blocks lint-regs mutants mutants-ci regs clean
.DEFAULT_GOAL := all

all: lint elab test

# -----------------------------------------------------------------------------
# Lint: Verilator -Wall and slang on every build, with and without checkers
# -----------------------------------------------------------------------------
lint: $(addprefix lint-,$(BUILDS)) lint-blocks lint-regs lint_engine

lint-%:
	@echo "== lint $*"
	$(VERILATOR) --lint-only -Wall --top-module wb_gnss_top -f rtl/$*.f
	$(VERILATOR) --lint-only -Wall --assert --top-module wb_gnss_top -f rtl/$*.f -f rtl/chk.f
	$(SLANG) --quiet --top wb_gnss_top -f rtl/$*.f -f rtl/chk.f

# -----------------------------------------------------------------------------
# Elaboration: latches, loops, undriven and multiply driven nets, unit resets
# -----------------------------------------------------------------------------
elab: $(addprefix elab-,$(BUILDS))

elab-%:
	@echo "== elab $*"
	@mkdir -p $(BUILD_DIR)/elab_$*
	WB_FILELIST=rtl/$*.f $(YOSYS) -q -l $(BUILD_DIR)/elab_$*/yosys.log -c syn/elab.tcl

# -----------------------------------------------------------------------------
# Tests: unit and top-level, one summary line
# -----------------------------------------------------------------------------
test:
	@$(PYTHON) dv/run_tests.py

-include $(wildcard dv/unit/*/*.mk)
-include dv/model/model.mk
-include $(wildcard dv/tb/*.mk)
-include $(wildcard dv/formal/*/*.mk)
-include $(wildcard dv/mutants/*/*.mk)
-include dv/cov/cov.mk

# -----------------------------------------------------------------------------
# Outside CI
# -----------------------------------------------------------------------------
model:
	bash dv/murphi/run.sh

FORMAL_TARGETS := $(patsubst dv/formal/%/,formal_%,$(sort $(dir $(wildcard dv/formal/*/*.sby))))

# every proof runs and prints its own line, also after another one fails
formal:
	@$(MAKE) --no-print-directory -k $(FORMAL_TARGETS)

synth:
	bash syn/run_synth.sh

# Layout of the hardened blocks, for example make pnr BLOCK=engine, and the
# port checks of their synthesized netlists without layout
BLOCK ?=
pnr:
	bash syn/run_pnr.sh $(BLOCK)

pnr-check:
	bash syn/run_pnr.sh --check $(BLOCK)

# A wrapper carries one side of each interface and a block uses only part of
# the shared packages, so unused signals and parameters are not reported here.
BLOCK_TOPS := wb_acq_block wb_acq_front_block wb_code_ram_block wb_dump_block wb_engine_block \
              wb_host_block wb_ingest_block wb_loop_block wb_meas_block wb_sched_block \
              wb_sched_banks_block wb_sched_core_block
lint-blocks:
	@for top in $(BLOCK_TOPS); do \
	  echo "== lint $$top"; \
	  $(VERILATOR) --lint-only -Wall -Wno-UNUSEDSIGNAL -Wno-UNUSEDPARAM \
	    --top-module $$top -f rtl/blocks.f || exit 1; \
	  $(SLANG) --quiet --top $$top -f rtl/blocks.f || exit 1; \
	done

mutants:
	$(PYTHON) dv/mutants/run_mutants.py

mutants-ci:
	$(PYTHON) dv/mutants/run_mutants.py --ci

regs:
	$(PYTHON) sw/gen_regs.py

# The generated header, register package and row tables must match their
# generator's output, and the header must compile.
lint-regs:
	@echo "== lint regs"
	$(PYTHON) sw/gen_regs.py --check
	$(CC) -fsyntax-only -std=c99 -Wall -Wextra -Werror -x c sw/wb_gnss_regs.h

clean:
	rm -rf $(BUILD_DIR)
