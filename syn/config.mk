# ============================================================================
# config.mk : OpenROAD flow setup for the Holbrook-XENG blocks
# ============================================================================
# Passed as DESIGN_CONFIG, with DESIGN set to hx_tile, hx_lta, hx_beam or hx_xeng.
# The results folder (DESIGN_NICKNAME) names every make variable that changes
# the netlist, because the flow does not synthesize again when only the
# defines or top parameters change.

DESIGN       ?= hx_tile
BUILD        ?= small
TILE_DIM     ?= 4
BEAMS        ?= 4
REPO_ROOT    := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))..)
RTL_DIR      := $(REPO_ROOT)/rtl
MACRO_DIR     = $(PLATFORM_DIR)

export PLATFORM          = asap7
export DESIGN_NAME       = $(DESIGN)

# ----------------------------------------------------------------------------
# Sources per block
# ----------------------------------------------------------------------------
COMMON_RTL   = $(RTL_DIR)/hx_reset_sync.v \
               $(RTL_DIR)/hx_clock_gate.v \
               $(RTL_DIR)/hx_ram_macro.v \
               $(RTL_DIR)/hx_ram_sp.v \
               $(RTL_DIR)/hx_ram_1r1w.v \
               $(RTL_DIR)/hx_fifo.v \
               $(RTL_DIR)/hx_reg_slice.v

ifeq ($(DESIGN),hx_tile)
export DESIGN_NICKNAME    = hx_tile_dim$(TILE_DIM)
export VERILOG_FILES      = $(RTL_DIR)/hx_reset_copy.v \
                            $(RTL_DIR)/hx_clock_gate.v \
                            $(RTL_DIR)/hx_tile_cell.v \
                            $(RTL_DIR)/hx_tile_drain.v \
                            $(RTL_DIR)/hx_tile.v
export VERILOG_TOP_PARAMS = DIM $(TILE_DIM)
export CORE_UTILIZATION   = 45
export PLACE_DENSITY      = 0.60
else ifeq ($(DESIGN),hx_lta)
export DESIGN_NICKNAME    = hx_lta_$(BUILD)
export VERILOG_FILES      = $(COMMON_RTL) $(sort $(wildcard $(RTL_DIR)/hx_lta*.v))
export CORE_UTILIZATION   = 40
export PLACE_DENSITY      = 0.60

# About 2,300 register-file write pins need 50 ps of hold each, on a clock
# that reaches the macros later than the flops writing them. Clock buffers
# every 5 um and stronger sink buffers bring the macros' clock closer to the
# flops', and the ASAP7 hold buffers (HB*xp67), which the platform lists as
# unused with every other fractional-drive cell, are allowed. Without both,
# hold repair stops at the flow's buffer limit (Build and Test, section
# 8.6). The list applies to every step, so synthesis and placement use the
# hold buffers too. It is the platform's list without HB*xp67, and override
# keeps the platform's own assignment, read later, from replacing it.
override export DONT_USE_CELLS = *x1p*_ASAP7* A*xp*_ASAP7* HAxp*_ASAP7* I*xp*_ASAP7* \
                                 M*xp*_ASAP7* N*xp*_ASAP7* O*xp*_ASAP7* X*xp*_ASAP7* \
                                 SDF* ICG*
export CTS_ARGS           = -sink_clustering_enable -repair_clock_nets \
                            -distance_between_buffers 5 -sink_buffer_max_cap_derate 0.1
else ifeq ($(DESIGN),hx_beam)
# BEAMS sets the beams that the tree builds, so a reduced layout can take
# fewer lanes of multipliers and accumulators.
export DESIGN_NICKNAME    = hx_beam_$(BUILD)_beams$(BEAMS)
export VERILOG_FILES      = $(COMMON_RTL) $(sort $(wildcard $(RTL_DIR)/hx_beam*.v))
export VERILOG_TOP_PARAMS = NUM_ANT $(BUILD_ANTENNAS) BEAMS $(BEAMS)
export CORE_UTILIZATION   = 40
export PLACE_DENSITY      = 0.60
else ifeq ($(DESIGN),hx_xeng)
# The whole block is synthesized and timed only, never placed
export DESIGN_NICKNAME    = hx_xeng_$(BUILD)
export VERILOG_FILES      = $(addprefix $(REPO_ROOT)/, \
                              $(shell grep -E '^[^+/].*\.v$$' $(RTL_DIR)/hx_xeng_$(BUILD).f))
export CORE_UTILIZATION   = 40
else
$(error config.mk: unknown DESIGN $(DESIGN), expected hx_tile, hx_lta, hx_beam or hx_xeng)
endif

ifneq ($(words $(BUILD))$(filter small large,$(BUILD)),1$(strip $(BUILD)))
$(error config.mk: unknown BUILD $(BUILD), expected small or large)
endif

BUILD_DEFINE   = $(if $(filter large,$(BUILD)),HX_BUILD_LARGE,HX_BUILD_SMALL)
BUILD_ANTENNAS = $(if $(filter large,$(BUILD)),64,32)

export VERILOG_INCLUDE_DIRS = $(RTL_DIR)
export VERILOG_DEFINES      = -D HX_ASAP7 -D HX_USE_MACROS -D $(BUILD_DEFINE)
export SDC_FILE             = $(REPO_ROOT)/syn/constraints.sdc

# ----------------------------------------------------------------------------
# Synthesis
# ----------------------------------------------------------------------------
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS         = -noabc
export ADDER_MAP_FILE     =

# The tile and the whole block are read with the Yosys Verilog frontend and
# synthesized hierarchically. slang uniquifies every instance, so each of the
# 1,024 cells of the large build would be mapped by abc on its own, while
# hx_tile_cell (kept by its RTL attribute) is mapped here once.
ifneq ($(filter hx_tile hx_xeng,$(DESIGN)),)
export SYNTH_HDL_FRONTEND =
export SYNTH_HIERARCHICAL = 1
endif

# ----------------------------------------------------------------------------
# SRAM macros
# ----------------------------------------------------------------------------
MACROS                = fakeram7_256x256 fakeram7_64x256 fakeram7_2048x39 \
                        fakeram7_256x32 fakeram7_256x34 fakeram7_128x64 \
                        fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46
export ADDITIONAL_LEFS = $(foreach macro,$(MACROS),$(MACRO_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(MACROS),$(MACRO_DIR)/lib/NLDM/$(macro).lib)
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY  = fake.*

# ----------------------------------------------------------------------------
# Corners
# ----------------------------------------------------------------------------
# Setup is closed at the slow corner and hold at both.
export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# ----------------------------------------------------------------------------
# Floorplan and routing
# ----------------------------------------------------------------------------
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN       = 2
export TNS_END_PERCENT   = 100

# Hold is repaired with 30 ps to spare, because the extracted parasitics after
# detailed routing come out below the global-route estimate.
export HOLD_SLACK_MARGIN = 30
