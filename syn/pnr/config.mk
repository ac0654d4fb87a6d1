# Layout of one unit on ASAP7, read by the stock flow's Makefile
# PNR_TOP, PNR_NETLIST and PNR_ROOT come from the make call, one unit at a time.

export PLATFORM        = asap7
export DESIGN_NAME     = $(PNR_TOP)
export DESIGN_NICKNAME = $(PNR_TOP)

# Netlist of our own synthesis and the shared constraints
export SYNTH_NETLIST_FILES = $(PNR_NETLIST)
export VERILOG_FILES       = $(PNR_NETLIST)
export SDC_FILE            = $(PNR_ROOT)/syn/imc.sdc

# RAM macros behind the RAM wrapper
PNR_MACROS = $(basename $(notdir $(shell cat $(PNR_ROOT)/rtl/macros.f)))
export ADDITIONAL_LEFS = $(foreach macro,$(PNR_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(PNR_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY = fake.*

# Slow and fast corners
# The macros have one Liberty file, which serves both corners.
export CORNER        = WC
export CORNERS       = WC BC
export WC_LIB_FILES  = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES  = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Floorplan and placement
export CORE_UTILIZATION ?= 45
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN       = 2
export PLACE_DENSITY    ?= 0.60
export MACRO_PLACE_HALO  = 2 2

# Pins on every track
# A unit has thousands of ports (memport about 5,000), which do not fit around a core of its
# area at every second track.
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks

# Per-corner figures at the end of the run
export POST_FINAL_REPORT_TCL = $(PNR_ROOT)/syn/pnr/signoff.tcl
