# =============================================================================
# host.mk : host interface unit test
# =============================================================================
HOST_BUILD  := $(BUILD_DIR)/unit_host
HOST_SEEDS  := 1 2
HOST_BUILDS := large small

# one build and one seed for a first pass over a mutant
ifdef UNIT_QUICK
HOST_SEEDS  := 1
HOST_BUILDS := large
endif
HOST_SRCS   := rtl/pkg/wb_pkg.sv rtl/pkg/wb_regs_pkg.sv \
               rtl/if/wb_reg_if.sv rtl/if/wb_csr_if.sv \
               rtl/common/wb_port_reg.sv \
               rtl/host/wb_ahb_slave.sv rtl/host/wb_host_regs.sv rtl/host/wb_host.sv \
               rtl/chk/wb_chk_reset.sv rtl/chk/wb_host_chk.sv rtl/chk/wb_host_bind.sv \
               dv/unit/host/tb_reg_slave.sv dv/unit/host/tb_host.sv
HOST_FLAGS  := --binary --timing --assert -j 0 -Wno-fatal -Wno-lint -Wno-style \
               --x-assign unique --x-initial unique --timescale 1ns/1ps --top-module tb_host

.PHONY: unit_host

$(HOST_BUILD)/large/Vtb_host: $(HOST_SRCS) dv/unit/host/host.mk
	@mkdir -p $(@D)
	$(VBUILD) $(HOST_FLAGS) -GNUM_CHANNELS=64 -GNUM_ARMS=6 -GNUM_BANDS=2 -GCODE_SLOTS=36 \
	  -Mdir $(@D) -o Vtb_host $(HOST_SRCS) >$(@D)/build.log 2>&1 \
	  || { cat $(@D)/build.log; echo "FAIL unit_host_build_large"; exit 1; }

$(HOST_BUILD)/small/Vtb_host: $(HOST_SRCS) dv/unit/host/host.mk
	@mkdir -p $(@D)
	$(VBUILD) $(HOST_FLAGS) -GNUM_CHANNELS=16 -GNUM_ARMS=3 -GNUM_BANDS=1 -GCODE_SLOTS=16 \
	  -Mdir $(@D) -o Vtb_host $(HOST_SRCS) >$(@D)/build.log 2>&1 \
	  || { cat $(@D)/build.log; echo "FAIL unit_host_build_small"; exit 1; }

unit_host: $(foreach b,$(HOST_BUILDS),$(HOST_BUILD)/$(b)/Vtb_host)
	@status=0; for build in $(HOST_BUILDS); do for seed in $(HOST_SEEDS); do \
	  echo "== tb_host $$build seed $$seed"; \
	  $(HOST_BUILD)/$$build/Vtb_host +verilator+rand+reset+2 +verilator+seed+$$seed +seed=$$seed \
	    | sed -e "s/^\(PASS\|FAIL\) \(.*\)/\1 $$build.$$seed.\2/" \
	    | tee $(HOST_BUILD)/$$build/seed$$seed.log; \
	  [ $${PIPESTATUS[0]} -eq 0 ] || { echo "FAIL $$build.$$seed.exit"; status=1; }; \
	  ! grep -q "^FAIL" $(HOST_BUILD)/$$build/seed$$seed.log || status=1; \
	done; done; exit $$status
