# Layout of the whole block or one unit on ASAP7 in the stock OpenROAD flow. The
# caller names the module (PNR_UNIT) and its gate netlist (PNR_NETLIST), and may
# give a copy of the constraints (PNR_SDC).

PNR_CONFIG_DIR := $(dir $(abspath $(lastword $(MAKEFILE_LIST))))

ifeq ($(strip $(PNR_UNIT)),)
  $(error PNR_UNIT is not set)
endif
ifeq ($(strip $(PNR_NETLIST)),)
  $(error PNR_NETLIST is not set)
endif

export PLATFORM        = asap7
export DESIGN_NAME     = $(PNR_UNIT)
export DESIGN_NICKNAME = $(PNR_UNIT)

export SYNTH_NETLIST_FILES = $(abspath $(PNR_NETLIST))
export SDC_FILE            = $(abspath $(or $(PNR_SDC),$(PNR_CONFIG_DIR)../cbf.sdc))

# Slow and fast corners. The RAM macro has one Liberty view, read at both.
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeram7_256x256.lef
export ADDITIONAL_LIBS = $(LIB_DIR)/fakeram7_256x256.lib
export CORNER          = WC
export CORNERS         = WC BC
export WC_LIB_FILES    = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES    = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export GDS_ALLOW_EMPTY = fake.*

# Floorplan and placement. Units whose pins, on every track, need a longer edge than
# their cells would give at the default utilisation have their own.
CORE_UTILIZATION_cbf_sched     = 20
CORE_UTILIZATION_cbf_delay_gen = 20
CORE_UTILIZATION_cbf_desc      = 20
export CORE_UTILIZATION   = $(or $(CORE_UTILIZATION_$(PNR_UNIT)),40)
export CORE_ASPECT_RATIO  = 1
export CORE_MARGIN        = 2
export PLACE_DENSITY     ?= 0.55
export MACRO_PLACE_HALO   = 2 2

# Units taken alone have wide ports, so pins may take every track of M4 and M5
export PLACE_PINS_ARGS    = -min_distance 1 -min_distance_in_tracks

# Timing repair. The hold margin keeps hold met once routed wires replace the
# estimates, and the second hold pass after the clock tree may add buffers up to
# HOLD_BUFFER_PERCENT of the design's instances.
export HOLD_SLACK_MARGIN  ?= 20
export SETUP_SLACK_MARGIN ?= 0
export TNS_END_PERCENT    ?= 100
export HOLD_BUFFER_PERCENT ?= 60
export PRE_CTS_TCL  = $(PNR_CONFIG_DIR)pre_cts.tcl
export POST_CTS_TCL = $(PNR_CONFIG_DIR)hold.tcl

# Per-corner slack, path and routing figures for the report reader
export POST_FINAL_REPORT_TCL = $(PNR_CONFIG_DIR)signoff.tcl
