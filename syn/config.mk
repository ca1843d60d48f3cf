# ============================================================================
# config.mk
# OpenROAD flow configuration of the instance on ASAP7
# ============================================================================

export PLATFORM               = asap7
export DESIGN_NAME            = tnx_top
export DESIGN_NICKNAME        = tnx_top

export SYN_ROOT              := $(dir $(abspath $(lastword $(MAKEFILE_LIST))))
export REPO_ROOT             := $(abspath $(SYN_ROOT)/..)

# VERILOG_FILES is passed by the top Makefile from rtl/tnx_top.f
export VERILOG_INCLUDE_DIRS   = $(REPO_ROOT)/rtl
export VERILOG_DEFINES        = -DTNX_SYNTH_MACROS
export SDC_FILE               = $(SYN_ROOT)/constraint.sdc

export SYNTH_HDL_FRONTEND     = slang
export SYNTH_ARGS             = -noabc

# Units and their larger submodules keep their hierarchy, so the statistics
# break the area down by module
export SYNTH_HIERARCHICAL     = 1
export SYNTH_MINIMUM_KEEP_SIZE = 400
export ADDER_MAP_FILE        :=

export ADDITIONAL_LEFS        = $(PLATFORM_DIR)/lef/fakeram7_2048x39.lef \
                                $(PLATFORM_DIR)/lef/fakeram7_64x256.lef
export ADDITIONAL_LIBS        = $(PLATFORM_DIR)/lib/NLDM/fakeram7_2048x39.lib \
                                $(PLATFORM_DIR)/lib/NLDM/fakeram7_64x256.lib

export CORNER                 = WC
export CORNERS                = WC BC
export WC_LIB_FILES           = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES           = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

export CORE_UTILIZATION       = 40
export PLACE_DENSITY          = 0.55
export MACRO_PLACE_HALO       = 2 2
export GDS_ALLOW_EMPTY        = fake.*

# The generated sine, window and log tables are inferred as read-only memories
# and mapped to logic. Every RAM array above 4,096 bits is a macro already
# (tnx_ram_macro), so only these tables pass the raised limit.
export SYNTH_MEMORY_MAX_BITS  = 32768
