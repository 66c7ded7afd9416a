export PLATFORM = asap7

# set by the project's Makefile for each unit
export DESIGN_NAME = $(PNR_TOP)
export DESIGN_NICKNAME = $(PNR_UNIT)
export SYNTH_NETLIST_FILES = $(PNR_NETLIST)
export SDC_FILE = $(PNR_SDC)
export PNR_SDC

# macros that the netlist instantiates
PNR_MACROS := $(shell sed -n 's/^ *\(fake[a-z0-9_]*\) .*/\1/p' $(PNR_NETLIST) | sort -u)
export ADDITIONAL_LEFS = $(foreach macro,$(PNR_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(PNR_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY = fake.*

# slow corner for the steps, both corners for timing
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Units carry wide buses between them, so pins take every track on two
# layers each way to fit on a die that is sized for the cells.
export IO_PLACER_H = M4 M6
export IO_PLACER_V = M5 M7
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks

# The dedup front at the product's sizes has 24 macros and over 20,000
# registers. Its macros are kept in a band along the top edge, which leaves
# the cells one block below them instead of a wall of Bloom arrays across the
# middle, and the clock enters below the cells. The lower density leaves room
# for hold buffers next to the input pins.
ifeq ($(PNR_UNIT),dedup)
export RTLMP_FENCE_LX ?= 0
export RTLMP_FENCE_LY ?= 170
export RTLMP_FENCE_UX ?= 300
export RTLMP_FENCE_UY ?= 300
export PLACE_DENSITY ?= 0.50
export IO_CONSTRAINTS = $(PNR_HOME)/dedup_pins.tcl
endif

# the lower density gives the router room around the scheduler's entry registers
ifeq ($(PNR_UNIT),sched)
export PLACE_DENSITY ?= 0.50
endif

# The retransmit manager's 160 macros leave narrow channels, and the macro
# placer finds more wires than tracks between them, so they keep a wider halo.
ifeq ($(PNR_UNIT),retx)
export MACRO_PLACE_HALO = 6 6
endif

export CORE_UTILIZATION ?= 40
export PLACE_DENSITY ?= 0.60
export MACRO_PLACE_HALO ?= 2 2

# each macro is moved a few nanometres after placement so that access vias
# on its M4 pins stay clear of its own M4 rails
export POST_MACRO_PLACE_TCL = $(PNR_HOME)/macro_pins.tcl

# Hold is repaired at the fast corner with a margin. Every unit output holds
# against the clock at the unit's reference pin, whose arrival moved by up
# to 32 ps between the repair and the extracted wires, so the margin covers
# that move.
export HOLD_SLACK_MARGIN ?= 40

# The port delays are counted from the unit's own clock once its tree is
# built (syn/gsk_toe.sdc), so the repair after the clock tree runs in the
# hook that sets them.
export SKIP_CTS_REPAIR_TIMING = 1
export POST_CTS_TCL = $(PNR_HOME)/unit_clock.tcl

export POST_FINAL_REPORT_TCL = $(PNR_HOME)/signoff.tcl
