# =============================================================================
# config.mk : OpenROAD flow settings for ASAP7
# =============================================================================

SDW_ROOT := $(abspath $(dir $(DESIGN_CONFIG))/..)

# Full or reduced size of the package
SDW_SIZE ?= full

# -----------------------------------------------------------------------------
# Design
# -----------------------------------------------------------------------------
export PLATFORM           = asap7
export DESIGN_NAME       ?= sdw_top
export VERILOG_FILES     ?= $(addprefix $(SDW_ROOT)/,$(shell grep -v '^//' $(SDW_ROOT)/rtl/sdw.f))
export VERILOG_DEFINES    = -D SDW_ASAP7_MACROS $(if $(filter reduced,$(SDW_SIZE)),-D SDW_REDUCED)
export SDC_FILE           = $(SDW_ROOT)/syn/constraint.sdc

# -----------------------------------------------------------------------------
# Synthesis
# -----------------------------------------------------------------------------
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS         = -noabc

# Map with the abc area script. The speed script took about three times as
# long per cell on the order table.
export ABC_AREA           = 1

# The platform adder map places HAxp5 cells, which its own dont-use list
# excludes, so adders are left to abc.
export ADDER_MAP_FILE     =

# -----------------------------------------------------------------------------
# RAM macros
# -----------------------------------------------------------------------------
SDW_MACROS                = fakeram7_2048x39 fakeregfile_128x64

export ADDITIONAL_LEFS    = $(foreach macro,$(SDW_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS    = $(foreach macro,$(SDW_MACROS),$(LIB_DIR)/$(macro).lib)
export GDS_ALLOW_EMPTY    = fake.*
export MACRO_PLACE_HALO   = 2 2

# The register-file tiles of the deep store are 8.4 um wide, and tiles placed
# 4 um apart left the cells on their pins no row to be legalized in, so they
# are spread with 4 um of rows between them
ifeq ($(DESIGN_NAME),sdw_deep)
export MACRO_PLACE_HALO   = 4 2
export MACRO_BLOCKAGE_HALO = 2
endif

# -----------------------------------------------------------------------------
# Corners
# -----------------------------------------------------------------------------
# The macro libraries carry one corner only, so both corners load them.
export CORNER             = WC
export CORNERS            = WC BC
export WC_LIB_FILES       = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES       = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# -----------------------------------------------------------------------------
# Floorplan and placement
# -----------------------------------------------------------------------------
export CORE_UTILIZATION  ?= 40

# Timing repair works on every violating endpoint, not the worst tenth
export TNS_END_PERCENT    = 100
