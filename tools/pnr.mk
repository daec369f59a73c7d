# Layout of the reduced build with the router, and equivalence of each routed netlist
#
#   make pnr                   every unit of PNR_UNITS, one line each
#   make pnr-unit UNIT=NAME    one unit
#   make pnr-table             the README table from the units' results
#
# FLOW_HOME names the OpenROAD flow folder, the one that holds its Makefile.

LAYPNR  ?= laypnr
EQCHECK ?= eqcheck
FLOW_HOME ?=

PNR_DIR   := $(abspath $(BUILD))/pnr
PNR_FILES := $(RTL_SMALL)
PNR_SDC   := syn/cbf.sdc
PNR_CHECK := syn/pnr/check.py
PNR_PLATFORM_LIBS = $(FLOW_HOME)/platforms/asap7/lib/NLDM

# The reduced block is some 800,000 cells, far more than the flow takes, so it is
# laid out unit by unit. The two AXI units inside the capture writer and the
# scheduler are laid out on their own as well.
PNR_UNITS ?= cbf_window_ctrl cbf_acq_ring cbf_regs cbf_capture cbf_capture_writer cbf_axi_rf_wr \
	cbf_axi_rf_rd cbf_sched cbf_desc cbf_axi_img cbf_out cbf_delay_gen cbf_chbuf cbf_interp_slice \
	cbf_interp_array cbf_sum_net cbf_compound

# The channel buffers are laid out at all 16 channels of the reduced size, about
# 430,000 cells of flops, which took 54 minutes in 7.1 GB on three threads. Parameters
# given here apply to synthesis and to the reference of the proof.
PNR_PARAMETERS_cbf_chbuf = CHANNELS=16
PNR_PARAMETERS = $(addprefix -G ,$(PNR_PARAMETERS_$(UNIT)))

# Slow-corner cells for synthesis; the macro's view comes last because the first
# file sets the time unit.
PNR_SYNTH_LIBS = $(addprefix $(PNR_PLATFORM_LIBS)/asap7sc7p5t_, \
	AO_RVT_SS_nldm_211120.lib.gz INVBUF_RVT_SS_nldm_220122.lib.gz OA_RVT_SS_nldm_211120.lib.gz \
	SEQ_RVT_SS_nldm_220123.lib SIMPLE_RVT_SS_nldm_211120.lib.gz) \
	$(PNR_PLATFORM_LIBS)/fakeram7_256x256.lib
PNR_DONT_USE = '*x1p*_ASAP7*' '*xp*_ASAP7*' 'SDF*' 'ICG*'

# The capture FIFO's two-clock store is a flop array of 8,224 bits at the reduced
# size, since no macro has a second clock, so the flop limit is raised above it.
PNR_MEM_MAX_BITS ?= 16384

PNR_THREADS ?= $(JOBS)

# Units with both clocks keep the source's register names and get the source in
# words with their flip-flops, for a second proof that pairs every register. The
# first proof leaves registers free, which a synchronizer fed through logic passes.
# A unit with the frame clock that is not listed here fails its proof.
PNR_PAIRED_UNITS ?= cbf_capture
PNR_PAIRED = $(filter $(UNIT),$(PNR_PAIRED_UNITS))
PNR_PAIRED_SYNTH = $(if $(PNR_PAIRED),--registers keep --undefined fixed --words $(PNR_UNIT_DIR)/eq/in/words.v)

pnr_empty :=
pnr_space := $(pnr_empty) $(pnr_empty)
pnr_comma := ,
PNR_EQ_LIBS = $(subst $(pnr_space),$(pnr_comma)$(pnr_space),$(foreach lib,$(PNR_SYNTH_LIBS),'$(lib)'))
PNR_EQ_WALL ?= 1800

.PHONY: pnr pnr-unit pnr-check-flow
pnr-check-flow:
	@test -n "$(FLOW_HOME)" -a -f "$(FLOW_HOME)/Makefile" \
	  || { echo "FLOW_HOME must name the OpenROAD flow folder"; exit 1; }
	@command -v $(LAYPNR) > /dev/null || { echo "$(LAYPNR) not found"; exit 1; }
	@command -v $(EQCHECK) > /dev/null || { echo "$(EQCHECK) not found"; exit 1; }

pnr: pnr-check-flow
	@mkdir -p $(PNR_DIR); rm -f $(PNR_DIR)/summary.txt; fail=0; for unit in $(PNR_UNITS); do \
	  $(MAKE) --no-print-directory pnr-unit UNIT=$$unit > $(PNR_DIR)/$$unit.log 2>&1 || fail=1; \
	  { grep -E "^(PASS|FAIL) " $(PNR_DIR)/$$unit.log | tail -1 | grep . \
	    || echo "FAIL $$unit: stopped before its check (see $(PNR_DIR)/$$unit.log)"; } \
	    | tee -a $(PNR_DIR)/summary.txt; \
	done; exit $$fail

# One unit: synthesis with the stages kept for the equivalence checker, the flow through
# its final report and the GDS merge, the routed netlist against the RTL (and, for a
# unit of PNR_PAIRED_UNITS, register by register), then the report reader. The
# sources and constraints are copied first, and synthesis, the flow and the
# reference all read that copy, so that an edit made during the run cannot set the
# netlist against other RTL.
PNR_UNIT_DIR = $(PNR_DIR)/$(UNIT)
PNR_FLOW_RESULTS = $(PNR_UNIT_DIR)/flow/results/asap7/$(UNIT)/base
PNR_FLOW_REPORTS = $(PNR_UNIT_DIR)/flow/reports/asap7/$(UNIT)/base
PNR_FLOW_LOGS = $(PNR_UNIT_DIR)/flow/logs/asap7/$(UNIT)/base
PNR_SRC = $(PNR_UNIT_DIR)/src
PNR_SOURCES = -F $(PNR_SRC)/$(notdir $(patsubst %/,%,$(dir $(PNR_FILES))))/$(notdir $(PNR_FILES)) \
	$(addprefix $(PNR_SRC)/,$(notdir $(MACRO_STUBS)))
PNR_CLOCKS = $$(grep -qw i_frame_clk $(PNR_UNIT_DIR)/synth/$(UNIT).v && echo "i_clk, i_frame_clk" || echo "i_clk")

pnr-unit: pnr-check-flow
	@test -n "$(UNIT)" || { echo "UNIT is not set"; exit 1; }
	@rm -rf $(PNR_UNIT_DIR); mkdir -p $(PNR_UNIT_DIR)/synth $(PNR_UNIT_DIR)/eq/in $(PNR_UNIT_DIR)/src
	@date +%s > $(PNR_UNIT_DIR)/started
	@cp -r $(dir $(PNR_FILES)) $(PNR_SDC) $(MACRO_STUBS) $(PNR_UNIT_DIR)/src/
	@echo "$(UNIT): synthesis"
	@$(GATESYN) --top $(UNIT) $(addprefix --lib ,$(PNR_SYNTH_LIBS)) --threads $(PNR_THREADS) \
	  $(PNR_PARAMETERS) $(addprefix --dont-use ,$(PNR_DONT_USE)) --sdc $(PNR_SRC)/$(notdir $(PNR_SDC)) --same-polarity \
	  --mem-max-bits $(PNR_MEM_MAX_BITS) $(PNR_PAIRED_SYNTH) --stages $(PNR_UNIT_DIR)/eq/in/stages \
	  --stat $(PNR_UNIT_DIR)/synth/stat.txt -o $(PNR_UNIT_DIR)/synth/$(UNIT).v \
	  $(PNR_SOURCES) > $(PNR_UNIT_DIR)/synth/synth.log 2>&1 \
	  || { tail -20 $(PNR_UNIT_DIR)/synth/synth.log; echo "$(UNIT) FAIL synthesis"; exit 1; }
	@echo "$(UNIT): layout"
	@env -u MAKEFLAGS -u MAKELEVEL $(MAKE) -f $(FLOW_HOME)/Makefile \
	  DESIGN_CONFIG=$(abspath syn/pnr/config.mk) WORK_HOME=$(PNR_UNIT_DIR)/flow \
	  PNR_UNIT=$(UNIT) PNR_NETLIST=$(PNR_UNIT_DIR)/synth/$(UNIT).v PNR_SDC=$(PNR_SRC)/$(notdir $(PNR_SDC)) \
	  OPENROAD_EXE=$$(command -v $(LAYPNR)) NUM_CORES=$(PNR_THREADS) finish \
	  > $(PNR_UNIT_DIR)/flow.log 2>&1 || echo "flow stopped, see flow.log" > $(PNR_UNIT_DIR)/flow.failed
	@echo "$(UNIT): equivalence"
	@$(GATESYN) ref --top $(UNIT) $(addprefix --lib ,$(PNR_SYNTH_LIBS)) $(PNR_PARAMETERS) \
	  -o $(PNR_UNIT_DIR)/eq/in/ref.v --findings $(PNR_UNIT_DIR)/eq/ref.findings \
	  $(PNR_SOURCES) > $(PNR_UNIT_DIR)/eq/ref.log 2>&1 \
	  || echo "reference not written" > $(PNR_UNIT_DIR)/eq/ref.failed
	@cp $(PNR_FLOW_RESULTS)/6_final.v $(PNR_UNIT_DIR)/eq/in/net.v 2> /dev/null || true
	@printf '%s\n' \
	  "input_paths:" \
	  "  - ['in/ref.v', 'in/ref.v.boxes']" \
	  "  - ['in/net.v', 'in/ref.v.boxes']" \
	  "verilog_design1_top: '$(UNIT)'" \
	  "verilog_design2_top: '$(UNIT)'" \
	  "liberty_files: [$(PNR_EQ_LIBS)]" \
	  "mode: replace" \
	  "golden_x: free" \
	  "coarse_cells: true" \
	  "clock: [$(PNR_CLOCKS)]" \
	  "hints: ['in/stages']" \
	  "budget_wall_s: $(PNR_EQ_WALL)" \
	  "threads: $(PNR_THREADS)" \
	  "report_json: 'report.json'" > $(PNR_UNIT_DIR)/eq/job.yaml
	@if grep -qw i_frame_clk $(PNR_UNIT_DIR)/synth/$(UNIT).v; then \
	  echo "control_rule: off" >> $(PNR_UNIT_DIR)/eq/job.yaml; fi
	@if [ -n "$(PNR_PAIRED)" ]; then \
	  sed -e "s|'in/ref.v', 'in/ref.v.boxes'|'in/words.v', 'in/ref.v.boxes'|" -e '/^control_rule: /d' \
	    -e 's|^coarse_cells: .*|coarse_cells: words|' -e "s|^report_json: .*|report_json: 'paired.json'|" \
	    $(PNR_UNIT_DIR)/eq/job.yaml > $(PNR_UNIT_DIR)/eq/paired.yaml; \
	  printf '%s\n' "registers: paired" "control_rule: on" "controls: plain" \
	    "keep_registered: ['@synchronizers']" >> $(PNR_UNIT_DIR)/eq/paired.yaml; fi
	@if [ -f $(PNR_UNIT_DIR)/eq/ref.failed ] || [ ! -f $(PNR_UNIT_DIR)/eq/in/net.v ]; then \
	  echo 5 > $(PNR_UNIT_DIR)/eq/exit_code; \
	elif grep -qw i_frame_clk $(PNR_UNIT_DIR)/synth/$(UNIT).v && [ -z "$(PNR_PAIRED)" ]; then \
	  echo "$(UNIT) has the frame clock but is not in PNR_PAIRED_UNITS" > $(PNR_UNIT_DIR)/eq/eq.log; \
	  echo 5 > $(PNR_UNIT_DIR)/eq/exit_code; \
	else \
	  cd $$(realpath $(PNR_UNIT_DIR)/eq) && $(EQCHECK) --config job.yaml > eq.log 2>&1; code=$$?; \
	  if [ $$code -eq 0 ] && [ -n "$(PNR_PAIRED)" ]; then \
	    if [ -s in/words.v ]; then $(EQCHECK) --config paired.yaml > paired.log 2>&1; code=$$?; \
	    else echo "no words from synthesis" > paired.log; code=5; fi; \
	  fi; \
	  echo $$code > exit_code; \
	fi
	@$(PYTHON) $(PNR_CHECK) --unit $(UNIT) --synth-stat $(PNR_UNIT_DIR)/synth/stat.txt \
	  --reports $(PNR_FLOW_REPORTS) --logs $(PNR_FLOW_LOGS) --flow-failed $(PNR_UNIT_DIR)/flow.failed \
	  --equivalence $(PNR_UNIT_DIR)/eq/exit_code --started $(PNR_UNIT_DIR)/started \
	  --gds $(PNR_FLOW_RESULTS)/6_final.gds \
	  --parameters "$(PNR_PARAMETERS_$(UNIT))" --record $(PNR_UNIT_DIR)/result.json

# The README table, one row for each unit of PNR_UNITS, from the results that the
# report reader kept. A unit without a result is named and fails the target.
.PHONY: pnr-table
pnr-table:
	@$(PYTHON) syn/pnr/table.py $(foreach unit,$(PNR_UNITS),$(PNR_DIR)/$(unit)/result.json)
