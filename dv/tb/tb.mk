# =============================================================================
# tb.mk : top-level testbench builds and tests
# =============================================================================
TB_BUILDS  := large large32 small
TB_SOURCES := dv/tb/wb_tb_ahb_if.sv dv/tb/wb_tb_adc_if.sv dv/tb/wb_tb_pkg.sv \
              dv/tb/wb_tb_port_chk.sv dv/tb/tb_top.sv
TB_DEPENDS := $(wildcard dv/tb/*.sv dv/tb/*.svh dv/tests/*.svh rtl/*/*.sv rtl/*.f)
TB_CHECKERS ?= $(wildcard rtl/chk.f)
TB_FLAGS   := --binary --timing -j 0 --assert --x-assign unique --x-initial unique \
              --timescale 1ps/1ps -Wno-fatal -Wno-lint -Wno-style \
              --top-module tb_top +incdir+dv/tb +incdir+dv/tests

.PHONY: tb_build tb_cases test_top $(addprefix tb_,$(TB_BUILDS))

tb_build: $(addprefix tb_,$(TB_BUILDS))

$(addprefix tb_,$(TB_BUILDS)): tb_%: $(BUILD_DIR)/tb_%/obj/Vtb_top

$(BUILD_DIR)/tb_%/obj/Vtb_top: $(TB_DEPENDS)
	@mkdir -p $(BUILD_DIR)/tb_$*
	@echo "== testbench $*"
	@$(VBUILD) --opt -O1 -- $(TB_FLAGS) -Mdir $(BUILD_DIR)/tb_$*/obj -f rtl/$*.f \
	  $(addprefix -f ,$(TB_CHECKERS)) $(TB_SOURCES) \
	  > $(BUILD_DIR)/tb_$*/build.log 2>&1 \
	  || (tail -20 $(BUILD_DIR)/tb_$*/build.log; rm -f $@; exit 1)

tb_cases:
	@TB_STEP=cases bash dv/tb/run_top.sh

# The model cases are made while the testbenches build, outside the job slots
# that the builds hold. A build that fails leaves its tests without a binary,
# and they count as failed.
test_top:
	@TB_STEP=cases bash dv/tb/run_top.sh & cases=$$!; \
	  $(MAKE) --no-print-directory -k tb_build || true; \
	  wait $$cases; \
	  TB_STEP=runs bash dv/tb/run_top.sh
