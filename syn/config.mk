# =============================================================================
# config.mk : OpenROAD flow settings for wb_gnss_top on ASAP7
# =============================================================================
export PLATFORM            = asap7
export DESIGN_NAME         = wb_gnss_top
export DESIGN_NICKNAME     = wb_gnss_$(WB_BUILD)

export VERILOG_FILES       = $(WB_VERILOG_FILES)
export SDC_FILE            = $(WB_ROOT)/syn/constraint.sdc

export SYNTH_HDL_FRONTEND  = slang
export SYNTH_ARGS          = -noabc
export SYNTH_HIERARCHICAL  = 0
export ADDER_MAP_FILE      =

export CORNER              = WC
export CORNERS             = WC BC
export MACRO_PLACE_HALO    = 2 2
export GDS_ALLOW_EMPTY     = fake.*

# -----------------------------------------------------------------------------
# Macros
# -----------------------------------------------------------------------------
# Every shape the RAM wrappers can instantiate, so a bank that changes its
# macro needs no edit here.
WB_MACROS = fakeram7_64x256 fakeram7_64x21 fakeram7_64x25 fakeram7_64x28 \
            fakeram7_128x64 fakeram7_256x32 fakeram7_256x34 fakeram7_256x256 \
            fakeram7_2048x39 fakeregfile_32x46 fakeregfile_64x64 fakeregfile_128x64

export ADDITIONAL_LEFS     = $(foreach m,$(WB_MACROS),$(PLATFORM_DIR)/lef/$(m).lef)
export ADDITIONAL_LIBS     = $(foreach m,$(WB_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(m).lib)
export WC_LIB_FILES        = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES        = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
