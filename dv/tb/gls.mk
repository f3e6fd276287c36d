# =============================================================================
# gls.mk : gate-level runs of the synthesized large build
# =============================================================================
.PHONY: gls gls_inputs gls_build gls_reset gls_top FORCE

GLS_NETLIST   ?= $(BUILD_DIR)/syn_large/results/asap7/wb_gnss_large/base/1_2_yosys.v
GLS_DIR       := $(BUILD_DIR)/gls
GLS_CELL_DIR  := $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GLS_CELLS     := $(sort $(wildcard $(GLS_CELL_DIR)/asap7sc7p5t_*RVT*.v)) $(GLS_CELL_DIR)/empty.v
GLS_LIB_DIR   := $(FLOW_HOME)/platforms/asap7/lib/NLDM
GLS_LIBS      := $(foreach family,AO INVBUF OA SEQ SIMPLE, \
                   $(wildcard $(GLS_LIB_DIR)/asap7sc7p5t_$(family)_RVT_TT_nldm_*.lib*))
GLS_MACROS    := dv/unit/ingest/wb_macro_models.sv
GLS_PACKAGES  := rtl/cfg/wb_cfg_large.sv rtl/pkg/wb_pkg.sv rtl/pkg/wb_regs_pkg.sv
GLS_JOBS      ?= 2
GLS_TIMEOUT   ?= 7200
GLS_FLAGS     := --binary --timing -j $(GLS_JOBS) --output-groups 0 --assert \
                 --x-assign unique --x-initial unique --timescale 1ps/1ps \
                 -Wno-fatal -Wno-lint -Wno-style --top-module tb_top \
                 +incdir+dv/tb +incdir+dv/tests +define+WB_GATE_LEVEL -CFLAGS -O1

gls: gls_reset gls_top

# -----------------------------------------------------------------------------
# Inputs
# -----------------------------------------------------------------------------
# A missing netlist or cell model stops the target, so nothing passes unrun.
gls_inputs:
	@for file in $(GLS_NETLIST) $(GLS_CELLS) $(GLS_LIBS) $(GLS_MACROS); do \
	  [ -s "$$file" ] || { echo "FAIL gls: $$file missing"; exit 1; }; \
	done
	@[ "$(words $(GLS_CELLS))" -ge 6 ] || { echo "FAIL gls: ASAP7 RVT cell models missing"; exit 1; }
	@[ "$(words $(GLS_LIBS))" -eq 5 ] || { echo "FAIL gls: ASAP7 RVT libraries missing"; exit 1; }

# -----------------------------------------------------------------------------
# Netlist from X in Icarus
# -----------------------------------------------------------------------------
gls_reset: gls_inputs
	@mkdir -p $(GLS_DIR)/reset
	@echo "== gls reset, Icarus, $(GLS_NETLIST)"
	@/usr/bin/time -v -o $(GLS_DIR)/reset/build_time.txt \
	  iverilog -g2012 -o $(GLS_DIR)/reset/sim -s tb_gls_reset dv/tb/tb_gls_reset.sv \
	  $(GLS_NETLIST) $(GLS_MACROS) $(GLS_CELLS) > $(GLS_DIR)/reset/build.log 2>&1 \
	  || { tail -20 $(GLS_DIR)/reset/build.log; echo "FAIL gls_reset build"; exit 1; }
	@/usr/bin/time -v -o $(GLS_DIR)/reset/run_time.txt \
	  timeout $(GLS_TIMEOUT) vvp -n $(GLS_DIR)/reset/sim > $(GLS_DIR)/reset/log 2>&1; \
	  code=$$?; grep "^GLS RESET" $(GLS_DIR)/reset/log; \
	  [ $$code -eq 0 ] && grep -q "^GLS RESET: PASS" $(GLS_DIR)/reset/log \
	  || { echo "FAIL gls_reset (exit code $$code)"; exit 1; }

# -----------------------------------------------------------------------------
# Netlist in the top-level testbench
# -----------------------------------------------------------------------------
# Verilator reads the netlist after Yosys has replaced every cell by the
# function of its Liberty cell and flattened it. The C++ of the cell models
# compiles far too slowly at this size. The macros stay as instances of their
# models, and the bound checkers are left out, because they bind into the RTL
# hierarchy. Only the packages of the RTL are read, for the testbench.
gls_build: gls_inputs $(GLS_DIR)/obj/Vtb_top

FORCE:

# The netlist path is kept in a file, so another netlist rebuilds the model.
$(GLS_DIR)/netlist.txt: FORCE
	@mkdir -p $(GLS_DIR)
	@echo "$(abspath $(GLS_NETLIST))" | cmp -s - $@ || echo "$(abspath $(GLS_NETLIST))" > $@

$(GLS_DIR)/netlist_flat.v: $(GLS_DIR)/netlist.txt $(GLS_NETLIST)
	@echo "== gls flatten, Yosys, $(GLS_NETLIST)"
	@/usr/bin/time -v -o $(GLS_DIR)/flatten_time.txt \
	  $(YOSYS) -q -l $(GLS_DIR)/flatten.log -p "read_liberty -ignore_miss_func $(GLS_LIBS); \
	  read_verilog -sv -lib syn/wb_macros_bb.sv; read_verilog $(GLS_NETLIST); \
	  hierarchy -check -top wb_gnss_top; flatten; opt_clean; stat; write_verilog -noattr $@" \
	  > /dev/null 2>&1 || { tail -20 $(GLS_DIR)/flatten.log; rm -f $@; echo "FAIL gls flatten"; exit 1; }

$(GLS_DIR)/obj/Vtb_top: $(GLS_DIR)/netlist_flat.v $(GLS_MACROS) $(GLS_PACKAGES) \
                        $(filter-out dv/tb/tb_gls_reset.sv,$(wildcard dv/tb/*.sv dv/tb/*.svh dv/tests/*.svh))
	@echo "== gls testbench, Verilator"
	@/usr/bin/time -v -o $(GLS_DIR)/build_time.txt \
	  $(VERILATOR) $(GLS_FLAGS) -Mdir $(GLS_DIR)/obj $(GLS_PACKAGES) $(GLS_DIR)/netlist_flat.v \
	  $(GLS_MACROS) $(TB_SOURCES) > $(GLS_DIR)/build.log 2>&1 \
	  || { tail -20 $(GLS_DIR)/build.log; rm -f $@; echo "FAIL gls_build"; exit 1; }

gls_top: gls_build
	@rm -rf $(GLS_DIR)/run
	@TB_LIST=dv/tests/gls_tests.txt TB_OUT=$(GLS_DIR)/run TB_BINARY=$(GLS_DIR)/obj/Vtb_top \
	  TB_TIMEOUT=$(GLS_TIMEOUT) TB_JOBS=$(GLS_JOBS) bash dv/tb/run_top.sh | tee $(GLS_DIR)/summary.txt
	@expected=$$(grep -cv -e '^\s*#' -e '^\s*$$' dv/tests/gls_tests.txt); \
	  grep -q "^$$expected passed, 0 failed$$" $(GLS_DIR)/summary.txt \
	  || { echo "FAIL gls_top"; exit 1; }
