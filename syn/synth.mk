SYNTH_PLATFORM ?= $(FLOW_HOME)/platforms/asap7
SYNTH_LIB_DIR := $(SYNTH_PLATFORM)/lib/NLDM
SYNTH_CORNER := SS
SYNTH_VT := RVT

# slow-corner standard cells, then the macro shapes that the RAM wrappers use
SYNTH_CELL_LIBS := \
  $(SYNTH_LIB_DIR)/asap7sc7p5t_AO_$(SYNTH_VT)_$(SYNTH_CORNER)_nldm_211120.lib.gz \
  $(SYNTH_LIB_DIR)/asap7sc7p5t_INVBUF_$(SYNTH_VT)_$(SYNTH_CORNER)_nldm_220122.lib.gz \
  $(SYNTH_LIB_DIR)/asap7sc7p5t_OA_$(SYNTH_VT)_$(SYNTH_CORNER)_nldm_211120.lib.gz \
  $(SYNTH_LIB_DIR)/asap7sc7p5t_SEQ_$(SYNTH_VT)_$(SYNTH_CORNER)_nldm_220123.lib \
  $(SYNTH_LIB_DIR)/asap7sc7p5t_SIMPLE_$(SYNTH_VT)_$(SYNTH_CORNER)_nldm_211120.lib.gz
SYNTH_MACROS := $(basename $(notdir $(filter syn/macros/fake%,$(shell cat syn/macros/macros.f))))
SYNTH_MACRO_LIBS := $(foreach macro,$(SYNTH_MACROS),$(SYNTH_LIB_DIR)/$(macro).lib)

# fast-corner cells for the hold check of the netlist
SYNTH_FAST_LIBS := \
  $(SYNTH_LIB_DIR)/asap7sc7p5t_AO_$(SYNTH_VT)_FF_nldm_211120.lib.gz \
  $(SYNTH_LIB_DIR)/asap7sc7p5t_INVBUF_$(SYNTH_VT)_FF_nldm_220122.lib.gz \
  $(SYNTH_LIB_DIR)/asap7sc7p5t_OA_$(SYNTH_VT)_FF_nldm_211120.lib.gz \
  $(SYNTH_LIB_DIR)/asap7sc7p5t_SEQ_$(SYNTH_VT)_FF_nldm_220123.lib \
  $(SYNTH_LIB_DIR)/asap7sc7p5t_SIMPLE_$(SYNTH_VT)_FF_nldm_211120.lib.gz \
  $(SYNTH_MACRO_LIBS)

# The cell library sets the units (ps, fF) because it is read first. The
# macro libraries are in ns and pF and are converted on reading.
SYNTH_LIBS := $(SYNTH_CELL_LIBS) $(SYNTH_MACRO_LIBS)

# tiny drives, scan flops and clock gates stay out, as in the platform
SYNTH_DONT_USE := *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*

SYNTH_SDC := syn/gsk_toe.sdc
SYNTH_DEFINES := GSK_MACROS SYNTHESIS
SYNTH_RESET := i_rst_n
SYNTH_PATHS ?= 2000
SYNTH_THREADS ?= 3

# Setup margin in ps held while the netlist is built, and taken off for the
# reports. The full design takes a tenth of the period, because its worst
# slack in the reports moved by about 200 ps between runs that differed only
# in logic elsewhere, and one such run missed the clock by 180 ps.
SYNTH_MARGIN ?= 0
SYNTH_FULL_MARGIN := 320

SYNTH_BASE := rtl/gsk_pkg.sv rtl/common.f
SYNTH_ENV = SYNTH_LIBS='$(SYNTH_LIBS)' SYNTH_DONT_USE='$(SYNTH_DONT_USE)' \
  SYNTH_SDC=$(SYNTH_SDC) SYNTH_DEFINES='$(SYNTH_DEFINES)' SYNTH_RESET=$(SYNTH_RESET) \
  SYNTH_PATHS=$(SYNTH_PATHS) SYNTH_THREADS=$(SYNTH_THREADS) SYNTH_MARGIN=$(SYNTH_MARGIN)
