# =============================================================================
# config.mk : OpenROAD flow setup for one reduced-size unit
# =============================================================================

ifeq ($(UNIT),)
  $(error UNIT must name one unit, for example UNIT=th_hazard)
endif

SYN_DIR  := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
REPO_DIR := $(abspath $(SYN_DIR)/..)

# -----------------------------------------------------------------------------
# Design
# -----------------------------------------------------------------------------

export PLATFORM        = asap7
export DESIGN_NAME     = $(UNIT)
export DESIGN_NICKNAME = tenorite_reduced
export FLOW_VARIANT    = $(UNIT)

export VERILOG_FILES   = $(addprefix $(REPO_DIR)/,$(shell grep -v '^-f' $(REPO_DIR)/rtl/th_home.f)) \
                         $(SYN_MACRO_STUBS)
export VERILOG_DEFINES = -D TH_ASAP7_MACROS
export SDC_FILE        = $(SYN_DIR)/constraints.sdc

# Every unit takes the reduced-build values from the package, and slang skips
# any name that a unit does not declare.
export VERILOG_TOP_PARAMS = SLICE_ID          0 \
                            NUM_TRACKERS      th_pkg::RED_NUM_TRACKERS \
                            INTERNAL_TRACKERS th_pkg::RED_INTERNAL_TRACKERS \
                            WB_ENTRIES        th_pkg::RED_WB_ENTRIES \
                            SF_SETS           th_pkg::RED_SF_SETS \
                            SLC_SETS          th_pkg::RED_SLC_SETS

# -----------------------------------------------------------------------------
# Macros
# -----------------------------------------------------------------------------

SYN_MACRO_STUBS := $(sort $(wildcard $(SYN_DIR)/fake*.v))
SYN_MACROS      := $(basename $(notdir $(SYN_MACRO_STUBS)))

export ADDITIONAL_LEFS = $(foreach macro,$(SYN_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(SYN_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY = fake.*

export MACRO_PLACE_HALO = 2 2

# The macro placer lines the fakeram7_256x256 macros up along the die edges,
# side by side and stacked, so the clock pin of many of them sits in the
# blocked 4 um gap between two macros. Clock tree synthesis puts the leaf
# buffer beside the pin, detailed placement then moves it tens of um away, and
# the macro clock arrives up to 350 ps after the flops that write it, which
# hold repair cannot make up within its buffer limit. The register-file
# macros of th_dbuf do the same. Units with these macros place them in columns
# whose pin edges face channels of standard cells.
MACRO_TCL_th_sf   = $(SYN_DIR)/macro_place.tcl
MACRO_TCL_th_slc  = $(SYN_DIR)/macro_place.tcl
MACRO_TCL_th_dbuf = $(SYN_DIR)/macro_place.tcl

# th_slc reads one of 16 banks of three macros each, so every bank's read data
# meets at the bank select. Its macros are stacked by bit slice, so that the
# select of a slice sits in the channel of its own macros.
STACK_BY_SLICE_th_slc = 1
export MACRO_STACK_BY_SLICE = $(STACK_BY_SLICE_$(UNIT))

ifneq ($(MACRO_TCL_$(UNIT)),)
  export MACRO_PLACEMENT_TCL = $(MACRO_TCL_$(UNIT))
  export CTS_ARGS = -sink_clustering_enable -repair_clock_nets \
                    -macro_clustering_size 4 \
                    -macro_clustering_max_diameter 40
endif

# -----------------------------------------------------------------------------
# Synthesis
# -----------------------------------------------------------------------------

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS         = -noabc

# No adder map, so adders go through the generic techmap and abc
export ADDER_MAP_FILE :=

# -----------------------------------------------------------------------------
# Corners
# -----------------------------------------------------------------------------

export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# -----------------------------------------------------------------------------
# Floorplan and run
# -----------------------------------------------------------------------------

# A unit with many ports for its logic is pin-limited, so its die is sized
# for its pins on M4 and M5 rather than for its cells.
UTILIZATION_th_dat_tx = 30

# th_trk_store in the reduced build is a flop array read through nine 32-way
# multiplexers of small two- and three-input cells. Packed at 0.60 it reaches
# 21 pins per square micrometre, and detailed routing does not converge
# although global routing has no overflow. Its die and placement are spread
# to hold the pin density under 16 per square micrometre.
UTILIZATION_th_trk_store   = 30
PLACE_DENSITY_th_trk_store = 0.45

# th_slc holds 60 macros and few cells. Its die is sized for two columns of
# eight data macros per bit slice with 127 um channels, and its placement
# skips the routability passes, which ran for over two hours on this die and
# still left global routing congested.
UTILIZATION_th_slc = 28
ROUTABILITY_th_slc = 0

export CORE_UTILIZATION = $(or $(UTILIZATION_$(UNIT)),40)
export GPL_ROUTABILITY_DRIVEN = $(or $(ROUTABILITY_$(UNIT)),1)
export PLACE_DENSITY    = $(or $(PLACE_DENSITY_$(UNIT)),0.60)
export NUM_CORES        = $(shell nproc)

# Slack per corner and unrouted nets for syn/pnr_table.py
export POST_FINAL_REPORT_TCL = $(SYN_DIR)/signoff.tcl
