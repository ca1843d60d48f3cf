# ============================================================================
# config.mk
# OpenROAD flow configuration of the instance and its units on ASAP7
# ============================================================================

export PLATFORM               = asap7

export SYN_ROOT              := $(dir $(abspath $(lastword $(MAKEFILE_LIST))))
export REPO_ROOT             := $(abspath $(SYN_ROOT)/..)

# Design selection
# UNIT empty builds the full instance, whose VERILOG_FILES the top Makefile
# passes from rtl/tnx_top.f. UNIT=dma (ctx, sched, dds, demod, vec, db) builds
# one unit on its own from rtl/tnx_<unit>.f, and UNIT=dtf the distance-to-fault
# engine from rtl/tnx_dtf.f.
UNIT                         ?=

ifeq ($(UNIT),)
export DESIGN_NAME            = tnx_top
export DESIGN_NICKNAME        = tnx_top
MACROS                        = fakeram7_2048x39 fakeram7_64x256
else
export DESIGN_NAME            = tnx_$(UNIT)
export DESIGN_NICKNAME        = tnx_$(UNIT)
endif

export VERILOG_INCLUDE_DIRS   = $(REPO_ROOT)/rtl
export VERILOG_DEFINES        = -DTNX_SYNTH_MACROS
export SDC_FILE               = $(SYN_ROOT)/constraint.sdc

export SYNTH_HDL_FRONTEND     = slang
export SYNTH_ARGS             = -noabc
export ADDER_MAP_FILE        :=

# Unit file lists
# The demodulator shares the sine generator listed under the synthesizer,
# so it is added to its own list.
UNIT_FILE_LIST                = $(or $(UNIT_FILES_$(UNIT)),$(shell awk '!/^[+-]/{print}' $(REPO_ROOT)/rtl/tnx_$(UNIT).f))
UNIT_SHARED                   = $(or $(UNIT_SHARED_$(UNIT)),rtl/tnx_fifo.v rtl/tnx_ram_sp.v rtl/tnx_ram_macro.v)
# The distance-to-fault engine lists its shared cells in its own file list
UNIT_SHARED_dtf               = rtl/tnx_ram_macro.v
UNIT_EXTRA_demod              = rtl/tnx_sincos.v rtl/tnx_sincos_rom.v
# The vector unit's complex multiply-add is laid out as a block of its own
UNIT_FILES_vec_cmac           = rtl/tnx_vec_cmac.v rtl/tnx_vec_norm.v

# Distance-to-fault engine by units
# The engine is laid out unit by unit, each from its own files and the
# default shared cells. The post-processor takes its CORDIC and log converter
# from the dB unit, the preparation stage its sine generator from the
# synthesizer, and the job queue its divider from the context unit.
UNIT_FILES_dtf_fetch          = rtl/tnx_dtf_fetch.v
UNIT_FILES_dtf_regs           = rtl/tnx_dtf_regs.v rtl/tnx_dtf_regs_queue.v rtl/tnx_ctx_div.v
UNIT_FILES_dtf_wr             = rtl/tnx_dtf_wr.v
UNIT_FILES_dtf_post           = rtl/tnx_dtf_post.v rtl/tnx_db_cordic.v rtl/tnx_db_atan_rom.v \
                                rtl/tnx_db_log.v rtl/tnx_db_log2_rom.v
UNIT_FILES_dtf_prep           = rtl/tnx_dtf_prep.v rtl/tnx_dtf_window.v rtl/tnx_dtf_window_rom.v \
                                rtl/tnx_dtf_window_log.v rtl/tnx_dtf_window_log_rom.v \
                                rtl/tnx_dtf_exp_rom.v rtl/tnx_dtf_kernel.v rtl/tnx_sincos.v \
                                rtl/tnx_sincos_rom.v
UNIT_FILES_dtf_fft            = rtl/tnx_dtf_fft.v rtl/tnx_dtf_bfly.v rtl/tnx_dtf_twiddle_mul.v \
                                rtl/tnx_dtf_product_mul.v rtl/tnx_dtf_cmul.v rtl/tnx_dtf_buffer.v \
                                rtl/tnx_dtf_seq.v rtl/tnx_dtf_twiddle.v rtl/tnx_dtf_twiddle_rom.v

# Blocks of the preparation stage and the transform
UNIT_FILES_dtf_kernel         = rtl/tnx_dtf_kernel.v rtl/tnx_sincos.v rtl/tnx_sincos_rom.v
UNIT_FILES_dtf_window_log     = rtl/tnx_dtf_window_log.v rtl/tnx_dtf_window_log_rom.v
UNIT_FILES_dtf_twiddle_mul    = rtl/tnx_dtf_twiddle_mul.v rtl/tnx_dtf_cmul.v
UNIT_FILES_dtf_product_mul    = rtl/tnx_dtf_product_mul.v rtl/tnx_dtf_cmul.v

# SRAM macros per unit
MACROS_ctx                    = fakeram7_64x256
MACROS_sched                  =
MACROS_dds                    =
MACROS_demod                  =
MACROS_vec                    = fakeram7_2048x39
MACROS_db                     = fakeram7_2048x39
MACROS_dma                    =
MACROS_vec_cmac               =
MACROS_dtf                    = fakeram7_2048x39
MACROS_dtf_fetch              =
MACROS_dtf_regs               =
MACROS_dtf_wr                 =
MACROS_dtf_post               =
MACROS_dtf_prep               = fakeram7_2048x39
MACROS_dtf_fft                = fakeram7_2048x39
MACROS_dtf_kernel             =
MACROS_dtf_window_log         =
MACROS_dtf_twiddle_mul        =
MACROS_dtf_product_mul        =

ifneq ($(UNIT),)
export VERILOG_FILES          = $(addprefix $(REPO_ROOT)/,$(UNIT_FILE_LIST) $(UNIT_EXTRA_$(UNIT)) $(UNIT_SHARED))
MACROS                        = $(MACROS_$(UNIT))

# Units are flattened, so placement sees one netlist
export SYNTH_HIERARCHICAL     = 0

# Reduced sizes
# A unit above about 40,000 cells is laid out with the top-level parameters
# in UNIT_PARAMETERS_<unit>, each given as NAME=value. The demodulator keeps
# channel 0, lane 0 and two start queue entries, and so leaves out four
# channels, three lanes with their channel products, the lane-sum adders and
# start values, and six queue entries.
UNIT_PARAMETERS_demod         = CHANNELS=1 BUILT_LANES=1 QUEUE_ENTRIES=2
# The synthesizer builds lanes 0 and 1 and leaves out lanes 2 and 3 with their
# phase accumulators, dither draws and the three-step phase offset of lane 3.
UNIT_PARAMETERS_dds           = LANES=2
# The vector unit keeps one of its three point slots, so it holds one point
# at a time and its slot entries and their selection are a third as large.
UNIT_PARAMETERS_vec           = SLOTS=1
# The context unit keeps contexts 0 and 1 and leaves out the state of
# contexts 2 to 7, which repeats theirs, so its context muxes and round
# robins select among two contexts instead of eight.
UNIT_PARAMETERS_ctx           = CONTEXTS=2
UNIT_PARAMETERS               = $(UNIT_PARAMETERS_$(UNIT))
ifneq ($(strip $(UNIT_PARAMETERS)),)
export VERILOG_TOP_PARAMS     = $(subst =, ,$(UNIT_PARAMETERS))
endif
LAYOUT_SIZE                   = $(or $(strip $(UNIT_PARAMETERS)),full)
else
# Units and their larger submodules keep their hierarchy, so the statistics
# break the area down by module
export SYNTH_HIERARCHICAL     = 1
export SYNTH_MINIMUM_KEEP_SIZE = 400
endif

# Units by blocks
# A unit above 40,000 cells at its layout size places some of its submodules
# as hard blocks, each laid out first on its own (UNIT=<block>) with signals
# on M2 to M5 and power pins on M5, so that the parent's M6 straps can cross
# it. The parent places it from the abstract views the flow writes of it: a
# LEF and a timing model per corner. Every block has registers at its ports
# or only short logic behind them, and the same ports as its instance.
#
# At one slot the vector unit is still about 53,000 cells, because its
# complex multiply-add, grid and interpolation pipelines are built once, so
# its complex multiply-add (about 20,000 cells) is a block, whose tag is then
# 8 bits, its default. The preparation stage places its kernel generator
# and log window, and the transform its two complex multipliers, as blocks.
# The lists are not named BLOCKS, which the flow reads as sub-designs of its
# own design tree.
UNIT_BLOCKS_vec               = vec_cmac
UNIT_BLOCKS_dtf_prep          = dtf_kernel dtf_window_log
UNIT_BLOCKS_dtf_fft           = dtf_twiddle_mul dtf_product_mul
BLOCK_UNITS                   = vec_cmac dtf_kernel dtf_window_log dtf_twiddle_mul dtf_product_mul
UNIT_BLOCKS                   = $(UNIT_BLOCKS_$(UNIT))

BLOCK_DIR                     = $(abspath $(WORK_HOME)/../$(1))/results/$(PLATFORM)/tnx_$(1)/base
BLOCK_LEFS                    = $(foreach block,$(UNIT_BLOCKS),$(call BLOCK_DIR,$(block))/tnx_$(block).lef)
BLOCK_LIBS_WC                 = $(foreach block,$(UNIT_BLOCKS),$(call BLOCK_DIR,$(block))/tnx_$(block)_WC.lib)
BLOCK_LIBS_BC                 = $(foreach block,$(UNIT_BLOCKS),$(call BLOCK_DIR,$(block))/tnx_$(block)_BC.lib)
BLOCK_GDS                     = $(foreach block,$(UNIT_BLOCKS),$(call BLOCK_DIR,$(block))/6_final.gds)

ifneq ($(filter $(UNIT),$(BLOCK_UNITS)),)
export MAX_ROUTING_LAYER      = M5
export PDN_TCL                = $(PLATFORM_DIR)/openRoad/pdn/BLOCK_grid_strategy.tcl
endif

# The parents' grids also connect their SRAM macros, whose power pins are on
# M4, to the M5 straps. The vector unit's script names its block, and
# syn/pnr_pdn_blocks.tcl takes the blocks of the distance-to-fault units from
# the black boxes of their synthesis.
PDN_TCL_vec                   = $(SYN_ROOT)pnr_pdn_vec.tcl
PDN_TCL_dtf_prep              = $(SYN_ROOT)pnr_pdn_blocks.tcl
PDN_TCL_dtf_fft               = $(SYN_ROOT)pnr_pdn_blocks.tcl
ifneq ($(PDN_TCL_$(UNIT)),)
export PDN_TCL                = $(PDN_TCL_$(UNIT))
endif

# The parent's power ring on M5 and M6 needs about 1.7 um beside the core,
# more than the flow's default margin of 1 um
ifneq ($(UNIT_BLOCKS),)
export CORE_MARGIN            = 4
export ADDITIONAL_GDS         = $(BLOCK_GDS)
endif

# Synthesis takes each block as a black box from its source and removes the
# source's parameters from its instance, because the block's timing model has
# none, and its timing models are read by the layout steps only.
ifneq ($(UNIT_BLOCKS),)
export SYNTH_BLACKBOXES       = $(addprefix tnx_,$(UNIT_BLOCKS))
export SYNTH_CANONICALIZE_TCL = $(SYN_ROOT)/pnr_block.tcl
endif

export ADDITIONAL_LEFS        = $(foreach macro,$(MACROS),$(PLATFORM_DIR)/lef/$(macro).lef) $(BLOCK_LEFS)
export ADDITIONAL_LIBS        = $(foreach macro,$(MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)

export CORNER                 = WC
export CORNERS                = WC BC
export WC_LIB_FILES           = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS) $(BLOCK_LIBS_WC)
export BC_LIB_FILES           = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS) $(BLOCK_LIBS_BC)

# The 2048 x 39 macro is 166.6 um tall, more than the side of the dB unit's
# core at 40 %, so that unit gets a lower utilization
CORE_UTILIZATION_db           = 30
# The transform's twelve SRAM macros and two blocks take two thirds of its
# area, so at 40 % its core would be 390 um wide, larger than any other unit,
# with a detailed route to match. At 55 % it is about as wide as the vector
# unit's.
CORE_UTILIZATION_dtf_fft      = 55
# The blocks route on four layers only
CORE_UTILIZATION_BLOCK        = $(if $(filter $(UNIT),$(BLOCK_UNITS)),30)
export CORE_UTILIZATION       = $(or $(CORE_UTILIZATION_$(UNIT)),$(CORE_UTILIZATION_BLOCK),40)
export PLACE_DENSITY          = 0.55
export MACRO_PLACE_HALO       = 2 2
export GDS_ALLOW_EMPTY        = fake.*

# Repair margins
# Setup and hold are repaired to a small positive slack before routing, because
# detailed routing and extraction move the slack by a few picoseconds.
# The context unit's first layout at a 10 ps hold margin missed hold at BC by
# 1.4 ps after detailed routing, on register-to-SRAM data paths whose macro
# clock arrives late through a balancing chain, so the units with SRAM macros
# laid out after it repair hold to 40 ps.
HOLD_SLACK_MARGIN_ctx         = 40
HOLD_SLACK_MARGIN_vec         = 40
HOLD_SLACK_MARGIN_dtf_prep    = 40
HOLD_SLACK_MARGIN_dtf_fft     = 40
export SETUP_SLACK_MARGIN     = 20
export HOLD_SLACK_MARGIN      = $(or $(HOLD_SLACK_MARGIN_$(UNIT)),10)

# Per-corner slack and unrouted nets for syn/pnr_report.py
export POST_FINAL_REPORT_TCL  = $(SYN_ROOT)/pnr_corners.tcl

# The generated sine, window and log tables are inferred as read-only memories
# and mapped to logic. Every RAM array above 4,096 bits is a macro already
# (tnx_ram_macro), so only these tables pass the raised limit. The window
# table of the distance-to-fault engine holds three windows in one ROM of
# 67,584 bits.
SYNTH_MEMORY_MAX_BITS_dtf     = 69632
SYNTH_MEMORY_MAX_BITS_dtf_prep = 69632
export SYNTH_MEMORY_MAX_BITS  = $(or $(SYNTH_MEMORY_MAX_BITS_$(UNIT)),32768)
