# Synthesis with gatesyn at the ASAP7 slow corner; included by tools/tools.mk.
#
# FLOW_HOME is the flow folder of OpenROAD-flow-scripts, which holds the ASAP7
# platform. The top Makefile defaults SIZE to small for the tests, so synthesis
# takes the full build unless SIZE is given.

FLOW_HOME ?= $(error set FLOW_HOME to the OpenROAD flow scripts' flow folder)
SYNTH_PLATFORM = $(FLOW_HOME)/platforms/asap7
SYNTH_LIB_DIR = $(SYNTH_PLATFORM)/lib/NLDM
SYNTH_VT ?= RVT
SYNTH_THREADS ?= 4
# Synthesis aims at 88% of the period: left to its own estimate it trades the
# slack for area and builds ripple-carry adders that its timing report then shows
# late. The constraints and the reports keep the full period. A design that holds a
# module kept at full size (the slice or the flop RAM, see SYNTH_KEEP) is built from
# the budgets at that module's ports and needs more: at 12% the slice's weight
# adders came out as ripple chains 36 ps late in the report, and at 14% and 16% the
# paths into its ports missed, while 18% to 22% met; the capture writer missed by
# 40 ps at 12% and met at 20%. Other units keep 12%, because at 20% the summing
# network missed by 171 ps in the report and the window controller by 6 ps in the
# estimate, against +23 and +263 ps at 12%.
SYNTH_WIDE_MARGIN := cbf_top cbf_datapath cbf_interp_array cbf_chbuf cbf_capture_writer cbf_axi_rf_wr
SYNTH_MARGIN ?= $(if $(and $(SYNTH_KEEP_SIZE),$(filter $(SYNTH_TOP),$(SYNTH_WIDE_MARGIN))),0.20,0.12)
SYNTH_SDC := syn/cbf.sdc
SYNTH_MACROS := fakeram7_256x256
SYNTH_DONT_USE := *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*

SYNTH_SIZE := $(if $(filter command line environment,$(origin SIZE)),$(SIZE),full)
SYNTH_LIST = $(if $(filter small,$(SYNTH_SIZE)),$(RTL_SMALL),$(RTL_FULL))
SYNTH_TOP = $(if $(UNIT),$(UNIT),cbf_top)
SYNTH_DIR = $(BUILD)/synth/$(SYNTH_SIZE)$(if $(UNIT),/$(UNIT))

# Slow corner, standard cells first (the first file sets the units), macros last
SYNTH_LIBS = $(foreach group,AO_$(SYNTH_VT)_SS_nldm_211120.lib.gz INVBUF_$(SYNTH_VT)_SS_nldm_220122.lib.gz \
	OA_$(SYNTH_VT)_SS_nldm_211120.lib.gz SEQ_$(SYNTH_VT)_SS_nldm_220123.lib \
	SIMPLE_$(SYNTH_VT)_SS_nldm_211120.lib.gz,$(SYNTH_LIB_DIR)/asap7sc7p5t_$(group)) \
	$(foreach macro,$(SYNTH_MACROS),$(SYNTH_LIB_DIR)/$(macro).lib)
SYNTH_VT_LEF_R := R
SYNTH_VT_LEF_L := L
SYNTH_VT_LEF_SLVT := SL
SYNTH_LEFS = $(SYNTH_PLATFORM)/lef/asap7_tech_1x_201209.lef \
	$(SYNTH_PLATFORM)/lef/asap7sc7p5t_28_$(SYNTH_VT_LEF_$(patsubst %VT,%,$(SYNTH_VT)))_1x_220121a.lef \
	$(foreach macro,$(SYNTH_MACROS),$(SYNTH_PLATFORM)/lef/$(macro).lef)

# At full size the slice and the flop RAM are built once and kept as modules, so that
# the array and the channel buffers are assembled from synthesized units and the whole
# block fits in memory. The reduced block stays flat for the netlist checks. The
# names are patterns, because a unit taken alone may hold only one of them.
SYNTH_KEEP ?= cbf_interp_slice* cbf_ram_flop*
SYNTH_KEEP_SIZE = $(if $(filter small,$(SYNTH_SIZE)),,$(SYNTH_KEEP))

# One run: top, file list, output folder, a folder for the stages or nothing, the
# modules kept, and 1 for the netlist as JSON
define synth_run
	@mkdir -p $(3)
	@rm -f $(3)/hold.rpt $(3)/hold.rpt.paths $(3)/summary.txt $(3)/worst.*.rpt $(3)/failing.*.rpt $(3)/endpoints.*.rpt
	@for f in $(SYNTH_LIBS) $(SYNTH_LEFS); do \
	  test -f $$f || { echo "synth: missing $$f"; exit 1; }; done
	@echo "synth $(1) from $(2) into $(3)"
	@set -o pipefail; $(GATESYN) tools/synth.tcl $(1) $(2) $(SYNTH_SDC) $(3) $(SYNTH_THREADS) \
	  "$(SYNTH_LIBS)" "$(SYNTH_LEFS)" "$(SYNTH_DONT_USE)" "" $(SYNTH_MARGIN) "$(4)" "$(5)" "$(6)" > $(3)/synth.log 2>&1 \
	  || { tail -30 $(3)/synth.log; echo "synth: gatesyn failed (log $(3)/synth.log)"; exit 1; }
	$(PYTHON) tools/synth_report.py $(3) --top $(1)
endef

.PHONY: synth synth-unit synth-summary
# The reduced block keeps its stages for make gate-eq
synth:
	$(call synth_run,cbf_top,$(SYNTH_LIST),$(BUILD)/synth/$(SYNTH_SIZE),$(if $(filter small,$(SYNTH_SIZE)),$(BUILD)/synth/small/stages),$(SYNTH_KEEP_SIZE))

# A unit as top, with the sizes of the build
synth-unit:
	@test -n "$(UNIT)" || { echo "synth-unit: give UNIT=cbf_name"; exit 1; }
	$(call synth_run,$(UNIT),$(SYNTH_LIST),$(BUILD)/synth/$(SYNTH_SIZE)/$(UNIT),,$(SYNTH_KEEP_SIZE))

# The summary of an earlier run, without synthesizing again
synth-summary:
	$(PYTHON) tools/synth_report.py $(SYNTH_DIR) --top $(SYNTH_TOP)

# Hold at the fast corner in OpenSTA, on the netlist of an earlier run
SYNTH_FAST_LIBS = $(subst _SS_,_FF_,$(SYNTH_LIBS))
STA ?= sta
.PHONY: synth-hold
synth-hold:
	@test -f $(SYNTH_DIR)/$(SYNTH_TOP).v || { echo "synth-hold: no netlist in $(SYNTH_DIR), run make synth first"; exit 1; }
	@rm -f $(SYNTH_DIR)/hold.rpt
	STA_NETLIST=$(SYNTH_DIR)/$(SYNTH_TOP).v STA_TOP=$(SYNTH_TOP) STA_SDC=$(SYNTH_SDC) \
	  STA_LIBS="$(SYNTH_FAST_LIBS)" STA_OUT=$(SYNTH_DIR)/hold.rpt \
	  $(STA) -no_splash -exit tools/synth_sta.tcl > $(SYNTH_DIR)/sta.log 2>&1 \
	  || { grep -v "^Warning 1212" $(SYNTH_DIR)/sta.log | tail -20; exit 1; }
	@if grep -q "^Error" $(SYNTH_DIR)/sta.log || ! test -f $(SYNTH_DIR)/hold.rpt; then \
	  grep "^Error" $(SYNTH_DIR)/sta.log; echo "synth-hold: the timer stopped (log $(SYNTH_DIR)/sta.log)"; exit 1; fi
	$(PYTHON) tools/synth_report.py $(SYNTH_DIR) --top $(SYNTH_TOP)

# Largest fan-out in the array's and the channel buffers' own logic, with the slices
# and the flop RAMs kept as modules, so that each of their input pins counts as one
# load. Each size is built from a scratch copy of the package that changes only
# NUM_CHANNELS, at the full depth count. A missed clock is shown, not judged, as
# make synth-unit judges timing.
SYNTH_FANOUT_UNITS ?= cbf_interp_array cbf_chbuf
SYNTH_FANOUT_CHANNELS ?= 16 32
SYNTH_FANOUT_DIR = $(BUILD)/synth/fanout
SYNTH_FANOUT_RUNS = $(foreach unit,$(SYNTH_FANOUT_UNITS),$(addprefix $(unit).,$(SYNTH_FANOUT_CHANNELS)))

.PHONY: synth-fanout synth-fanout-table
synth-fanout: $(addprefix synth-fanout-,$(SYNTH_FANOUT_RUNS))
	@$(MAKE) --no-print-directory synth-fanout-table

synth-fanout-table:
	$(PYTHON) tools/synth_fanout.py $(addprefix $(SYNTH_FANOUT_DIR)/,$(SYNTH_FANOUT_RUNS))

# Package copy and file list of one channel count
$(SYNTH_FANOUT_DIR)/rtl%/cbf.f: rtl/cbf_pkg.sv rtl/cbf_files.f
	@mkdir -p $(@D)
	@sed 's/^\(  localparam int NUM_CHANNELS = \)128;$$/\1$*;/' rtl/cbf_pkg.sv > $(@D)/cbf_pkg.sv
	@test "$$(diff rtl/cbf_pkg.sv $(@D)/cbf_pkg.sv | grep -c '^>')" = 1 \
	  || { echo "synth-fanout: the full build's NUM_CHANNELS line was not found once"; exit 1; }
	@test "$$(grep -c '^cbf_pkg.sv$$' rtl/cbf_files.f)" = 1 \
	  || { echo "synth-fanout: the file list does not name the package once"; exit 1; }
	@{ echo $(abspath $(@D))/cbf_pkg.sv; grep -v '^cbf_pkg.sv$$' rtl/cbf_files.f | sed 's|^|$(abspath rtl)/|'; } > $@

synth-fanout-%:
	@$(MAKE) --no-print-directory $(SYNTH_FANOUT_DIR)/rtl$(subst .,,$(suffix $*))/cbf.f
	@mkdir -p $(SYNTH_FANOUT_DIR)/$*
	@echo "synth $(basename $*) at $(subst .,,$(suffix $*)) channels into $(SYNTH_FANOUT_DIR)/$*"
	@set -o pipefail; $(GATESYN) tools/synth.tcl $(basename $*) $(SYNTH_FANOUT_DIR)/rtl$(subst .,,$(suffix $*))/cbf.f \
	  $(SYNTH_SDC) $(SYNTH_FANOUT_DIR)/$* $(SYNTH_THREADS) \
	  "$(SYNTH_LIBS)" "$(SYNTH_LEFS)" "$(SYNTH_DONT_USE)" "" $(SYNTH_MARGIN) "" "$(SYNTH_KEEP)" 1 \
	  > $(SYNTH_FANOUT_DIR)/$*/synth.log 2>&1 \
	  || { tail -30 $(SYNTH_FANOUT_DIR)/$*/synth.log; echo "synth: gatesyn failed (log $(SYNTH_FANOUT_DIR)/$*/synth.log)"; exit 1; }
	@$(PYTHON) tools/synth_report.py $(SYNTH_FANOUT_DIR)/$* --top $(basename $*) || test $$? = 1
