# =============================================================================
# engine.mk : engine unit testbench, both builds
# =============================================================================
ROOT          ?= $(CURDIR)
# Sources are named relative to the repository when it is the working
# folder, because Verilator copies their names into the generated code and
# a build in a copy of the repository then reuses the unchanged objects.
ENGINE_SRC    := $(if $(filter $(CURDIR),$(ROOT)),.,$(ROOT))
UNIT_ENGINE   := $(ROOT)/build/unit_engine
ENGINE_TB_DIR := $(ENGINE_SRC)/dv/unit/engine
VERILATOR     ?= verilator
ENGINE_SEEDS  ?= 1 2
ENGINE_BUILDS := large small

# one build and one seed for a first pass over a mutant
ifdef UNIT_QUICK
ENGINE_SEEDS  := 1
ENGINE_BUILDS := large
endif
ENGINE_JOBS   ?= $(shell nproc)

ENGINE_RTL := \
	$(ENGINE_SRC)/rtl/pkg/wb_pkg.sv \
	$(ENGINE_SRC)/rtl/engine/wb_engine_pkg.sv \
	$(ENGINE_SRC)/rtl/if/wb_visit_if.sv \
	$(ENGINE_SRC)/rtl/if/wb_ring_rd_if.sv \
	$(ENGINE_SRC)/rtl/if/wb_coderam_if.sv \
	$(ENGINE_SRC)/rtl/if/wb_dump_if.sv \
	$(ENGINE_SRC)/rtl/if/wb_setup_if.sv \
	$(ENGINE_SRC)/rtl/if/wb_issue_if.sv \
	$(ENGINE_SRC)/rtl/if/wb_marker_if.sv \
	$(ENGINE_SRC)/rtl/if/wb_phase_if.sv \
	$(ENGINE_SRC)/rtl/if/wb_mix_if.sv \
	$(ENGINE_SRC)/rtl/if/wb_replica_if.sv \
	$(ENGINE_SRC)/rtl/if/wb_psum_if.sv \
	$(ENGINE_SRC)/rtl/if/wb_final_if.sv \
	$(ENGINE_SRC)/rtl/if/wb_latch_if.sv \
	$(ENGINE_SRC)/rtl/if/wb_meas_if.sv \
	$(ENGINE_SRC)/rtl/common/wb_ram_1r1w.sv \
	$(ENGINE_SRC)/rtl/engine/wb_split_tree.sv \
	$(ENGINE_SRC)/rtl/engine/wb_code_window.sv \
	$(ENGINE_SRC)/rtl/engine/wb_visit_setup.sv \
	$(ENGINE_SRC)/rtl/engine/wb_code_nco.sv \
	$(ENGINE_SRC)/rtl/engine/wb_code_gen.sv \
	$(ENGINE_SRC)/rtl/engine/wb_carrier_nco.sv \
	$(ENGINE_SRC)/rtl/engine/wb_mixer.sv \
	$(ENGINE_SRC)/rtl/engine/wb_correlator.sv \
	$(ENGINE_SRC)/rtl/engine/wb_accum.sv \
	$(ENGINE_SRC)/rtl/common/wb_port_reg.sv \
	$(ENGINE_SRC)/rtl/engine/wb_visit_end.sv \
	$(ENGINE_SRC)/rtl/engine/wb_meas_latch.sv \
	$(ENGINE_SRC)/rtl/engine/wb_engine.sv \
	$(ENGINE_SRC)/rtl/chk/wb_chk_reset.sv \
	$(ENGINE_SRC)/rtl/chk/wb_engine_chk.sv \
	$(ENGINE_SRC)/rtl/chk/wb_engine_bind.sv

ENGINE_TB := \
	$(ENGINE_TB_DIR)/tb_engine_pkg.sv \
	$(ENGINE_TB_DIR)/tb_engine_ring.sv \
	$(ENGINE_TB_DIR)/tb_engine_code.sv \
	$(ENGINE_TB_DIR)/tb_engine.sv \
	$(ENGINE_TB_DIR)/engine_model.cpp

CODE_RAM_RTL := \
	$(ENGINE_SRC)/rtl/pkg/wb_pkg.sv \
	$(ENGINE_SRC)/rtl/if/wb_coderam_if.sv \
	$(ENGINE_SRC)/rtl/if/wb_reg_if.sv \
	$(ENGINE_SRC)/rtl/common/wb_ram_sp.sv \
	$(ENGINE_SRC)/rtl/common/wb_port_reg.sv \
	$(ENGINE_SRC)/rtl/engine/wb_code_ram.sv \
	$(ENGINE_SRC)/rtl/chk/wb_chk_reset.sv \
	$(ENGINE_SRC)/rtl/chk/wb_code_ram_chk.sv \
	$(ENGINE_SRC)/rtl/chk/wb_engine_bind.sv

ENGINE_VFLAGS := --binary --timing --assert -j $(ENGINE_JOBS) --top-module tb_engine \
	--x-assign unique --x-initial unique -Wno-fatal -Wno-DECLFILENAME -Wno-WIDTH \
	-CFLAGS -std=c++17

.PHONY: unit_engine
unit_engine: $(foreach b,$(ENGINE_BUILDS),$(UNIT_ENGINE)/$(b)/Vtb_engine $(UNIT_ENGINE)/$(b)/Vtb_code_ram)
	@status=0; \
	for build in $(ENGINE_BUILDS); do \
	  for bench in engine code_ram; do \
	    for seed in $(ENGINE_SEEDS); do \
	      log=$(UNIT_ENGINE)/$$build/$${bench}_$$seed.log; \
	      if timeout 120 $(UNIT_ENGINE)/$$build/Vtb_$$bench +seed=$$seed \
	          +verilator+rand+reset+2 +verilator+seed+$$seed > $$log 2>&1 \
	          && grep -q "unit_$$bench: PASS" $$log; then \
	        echo "PASS $${bench}_$${build}_seed$$seed ($$(grep -m1 ' passed, ' $$log))"; \
	      else \
	        echo "FAIL $${bench}_$${build}_seed$$seed (see $$log)"; \
	        grep -m10 "ERROR\|Error\|Assertion" $$log; \
	        status=1; \
	      fi; \
	    done; \
	  done; \
	  log=$(UNIT_ENGINE)/$$build/code_stress.log; \
	  if timeout 120 $(UNIT_ENGINE)/$$build/Vtb_engine +seed=1 +code_stress \
	      +verilator+rand+reset+2 +verilator+seed+1 > $$log 2>&1 \
	      && grep -q "unit_engine: PASS" $$log; then \
	    echo "PASS engine_code_stress_$${build} ($$(grep -m1 ' passed, ' $$log))"; \
	  else \
	    echo "FAIL engine_code_stress_$${build} (see $$log)"; \
	    grep -m10 "ERROR\|Error\|Assertion" $$log; \
	    status=1; \
	  fi; \
	done; \
	if [ $$status -eq 0 ]; then echo "unit_engine: PASS"; else echo "unit_engine: FAIL"; fi; \
	exit $$status

$(UNIT_ENGINE)/%/Vtb_engine: $(ENGINE_RTL) $(ENGINE_TB) $(ENGINE_SRC)/rtl/cfg/wb_cfg_%.sv
	@mkdir -p $(UNIT_ENGINE)/$*
	@$(VBUILD) $(ENGINE_VFLAGS) --Mdir $(UNIT_ENGINE)/$*/obj -o ../Vtb_engine \
	  $(ENGINE_SRC)/rtl/cfg/wb_cfg_$*.sv $(ENGINE_RTL) $(ENGINE_TB) > $(UNIT_ENGINE)/$*/build.log 2>&1 \
	  || (tail -40 $(UNIT_ENGINE)/$*/build.log; exit 1)

$(UNIT_ENGINE)/%/Vtb_code_ram: $(CODE_RAM_RTL) $(ENGINE_TB_DIR)/tb_code_ram.sv $(ENGINE_SRC)/rtl/cfg/wb_cfg_%.sv
	@mkdir -p $(UNIT_ENGINE)/$*
	@$(VBUILD) $(subst tb_engine,tb_code_ram,$(ENGINE_VFLAGS)) --Mdir $(UNIT_ENGINE)/$*/ram_obj \
	  -o ../Vtb_code_ram $(ENGINE_SRC)/rtl/cfg/wb_cfg_$*.sv $(CODE_RAM_RTL) \
	  $(ENGINE_TB_DIR)/tb_code_ram.sv > $(UNIT_ENGINE)/$*/ram_build.log 2>&1 \
	  || (tail -40 $(UNIT_ENGINE)/$*/ram_build.log; exit 1)

# -----------------------------------------------------------------------------
# Lint and elaboration of the engine and the code RAM, both builds
# -----------------------------------------------------------------------------
# The engine is checked through its layout wrapper. The code RAM has no
# wrapper of its own, so a flat-port shell stands in for one, and its run
# waives the package parameters that only the engine reads.
ENGINE_LINT_SRC  := $(filter-out %_chk.sv %_bind.sv %_chk_reset.sv,$(ENGINE_RTL)) \
	$(ROOT)/rtl/if/wb_reg_if.sv $(ROOT)/rtl/common/wb_ram_sp.sv $(ROOT)/rtl/engine/wb_code_ram.sv \
	$(ROOT)/rtl/blocks/wb_engine_block.sv $(ENGINE_TB_DIR)/wb_code_ram_lint.sv
ENGINE_CHK_SRC   := $(ROOT)/rtl/chk/wb_chk_reset.sv $(ROOT)/rtl/chk/wb_engine_chk.sv $(ROOT)/rtl/chk/wb_code_ram_chk.sv \
	$(ROOT)/rtl/chk/wb_engine_bind.sv
ENGINE_LINT_TOPS := wb_engine_block wb_code_ram_lint

.PHONY: lint_engine
lint_engine:
	@mkdir -p $(ROOT)/build/engine_elab
	@set -e; for build in large small; do for top in $(ENGINE_LINT_TOPS); do \
	  waivers=$(ENGINE_TB_DIR)/lint.vlt; \
	  [ $$top = wb_engine_block ] || waivers="$$waivers $(ENGINE_TB_DIR)/lint_code_ram.vlt"; \
	  $(VERILATOR) --lint-only -Wall $$waivers $(ROOT)/rtl/cfg/wb_cfg_$$build.sv \
	    $(ENGINE_LINT_SRC) $(ENGINE_CHK_SRC) --top-module $$top; \
	  slang -q $(ROOT)/rtl/cfg/wb_cfg_$$build.sv $(ENGINE_LINT_SRC) $(ENGINE_CHK_SRC) --top $$top; \
	  yosys -q -l $(ROOT)/build/engine_elab/elab_$${build}_$$top.log -p "read_slang \
	    $(ROOT)/syn/wb_macros_bb.sv $(ROOT)/rtl/cfg/wb_cfg_$$build.sv $(ENGINE_LINT_SRC) --top $$top; \
	    hierarchy -top $$top; proc; check -assert; \
	    select -assert-none t:\$$dlatch t:\$$adlatch t:\$$sr" > /dev/null; \
	  echo "lint_engine $$build $$top: PASS"; \
	done; done
