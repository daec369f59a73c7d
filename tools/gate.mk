# Gate-level checks of the reduced-size netlist; included by tools/tools.mk.

# The netlist comes from `make synth SIZE=small`. Every target refuses a missing
# netlist, and one older than any RTL source, because the RTL may have moved on since.

POPPY ?= poppy
EQCHECK ?= eqcheck
GATE_DIR = $(BUILD)/gate
GATE_NETLIST ?= $(BUILD)/synth/small/cbf_top.v
GATE_STAGES ?= $(BUILD)/synth/small/stages
GATE_FILES := dv/gate/gate_small.f
GATE_TEST ?= top_single
GATE_SEED ?= 1
GATE_CELL_DIR = $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GATE_CELLS = $(sort $(wildcard $(GATE_CELL_DIR)/*RVT*.v)) $(GATE_CELL_DIR)/empty.v
GATE_EQ_WALL ?= 3600
GATE_EQ_THREADS ?= 4

# The libraries of the synthesis run, at its slow corner
GATE_LIBS = $(foreach group,AO_RVT_SS_nldm_211120.lib.gz INVBUF_RVT_SS_nldm_220122.lib.gz \
	OA_RVT_SS_nldm_211120.lib.gz SEQ_RVT_SS_nldm_220123.lib SIMPLE_RVT_SS_nldm_211120.lib.gz, \
	$(FLOW_HOME)/platforms/asap7/lib/NLDM/asap7sc7p5t_$(group)) \
	$(FLOW_HOME)/platforms/asap7/lib/NLDM/fakeram7_256x256.lib

# Inputs: the netlist, newer than the RTL, and the cell models
define gate_inputs
	@test -n "$(FLOW_HOME)" || { echo "gate: set FLOW_HOME to the OpenROAD flow scripts' flow folder"; exit 1; }
	@test -f $(GATE_NETLIST) || { echo "gate: no netlist $(GATE_NETLIST); run make synth SIZE=small"; exit 1; }
	@stale=$$(find rtl syn/macros -newer $(GATE_NETLIST) \( -name '*.sv' -o -name '*.v' -o -name '*.f' \) | tr '\n' ' '); \
	  test -z "$$stale" || { echo "gate: $(GATE_NETLIST) is older than $$stale; run make synth SIZE=small"; exit 1; }
	@for f in $(1); do test -f $$f || { echo "gate: missing $$f"; exit 1; }; done
endef

.PHONY: gate-sim gate-xreset gate-eq

# The harness's own test with the netlist in place of the RTL. Specify blocks are off,
# so the cells switch at once, as the RTL does.
gate-sim:
	$(call gate_inputs,$(GATE_CELLS) $(GATE_FILES) dv/unit/$(GATE_TEST)/$(GATE_TEST).cpp)
	@mkdir -p $(GATE_DIR)/sim
	@log=$(GATE_DIR)/sim/$(GATE_TEST).$(GATE_SEED).log; \
	echo "gate-sim $(GATE_TEST) seed $(GATE_SEED) (log $$log)"; \
	if $(POPPY) sim --timescale 1ps/1ps -F $(GATE_FILES) dv/top/tb_top_harness.sv \
	    $(GATE_NETLIST) $(GATE_CELLS) -nospecify --c-include $(abspath dv/model) \
	    dv/top/harness.cpp dv/unit/$(GATE_TEST)/$(GATE_TEST).cpp $(MODEL_SRC) \
	    --top tb_top_harness --seed $(GATE_SEED) +seed=$(GATE_SEED) > $$log 2>&1 \
	  && grep -q "^$(GATE_TEST): PASS" $$log; then \
	  grep "^$(GATE_TEST): PASS" $$log; \
	else tail -30 $$log; echo "gate-sim: FAIL (log $$log)"; exit 1; fi

# Four states and no start values: every register and RAM word of the netlist is x
# until the reset sets it.
gate-xreset:
	$(call gate_inputs,$(GATE_CELLS) $(GATE_FILES) dv/gate/tb_gate_reset.sv)
	@mkdir -p $(GATE_DIR)/xreset
	@log=$(GATE_DIR)/xreset/run.log; \
	echo "gate-xreset (log $$log)"; \
	if $(POPPY) sim --timescale 1ps/1ps -F $(GATE_FILES) dv/gate/tb_gate_reset.sv $(GATE_NETLIST) $(GATE_CELLS) -nospecify \
	    --top tb_gate_reset --seed $(GATE_SEED) > $$log 2>&1 \
	  && grep -q "^tb_gate_reset: PASS" $$log; then \
	  grep "^tb_gate_reset: PASS" $$log; \
	else grep -E "^(ERROR|FATAL|tb_gate_reset)" $$log | tail -30; echo "gate-xreset: FAIL (log $$log)"; exit 1; fi

# eqcheck refuses inputs in its working folder and paths through links, so the
# reference and a copy of the netlist go one folder below it. The reference holds x
# where no arm of a unique case matches (its findings list them), so an x of the
# reference may take any value. The synthesis run's stages guide the pairing of
# registers. Both clocks are listed, and with two clocks the pulse
# rule is off. Registers are free, so a synchronizer fed through logic or joined
# with another register still passes, and the constraints only bound the delay
# between the clocks. This netlist's crossings are therefore not checked. make pnr
# pairs the registers of cbf_capture, in a synthesis of its own (see the tools notes).
GATE_EQ_JOB = $(GATE_DIR)/eq/job.yaml
gate-eq:
	$(call gate_inputs,$(GATE_LIBS) $(GATE_STAGES)/ladder.txt)
	@rm -rf $(GATE_DIR)/eq && mkdir -p $(GATE_DIR)/eq/in
	@cp $(GATE_NETLIST) $(GATE_DIR)/eq/in/net.v
	@cp -r $(GATE_STAGES) $(GATE_DIR)/eq/in/stages
	@echo "gate-eq: reference from $(RTL_SMALL)"
	@$(GATESYN) ref --top cbf_top $(addprefix --lib ,$(GATE_LIBS)) --empty-blackboxes \
	  -o $(GATE_DIR)/eq/in/ref.v --findings $(GATE_DIR)/eq/in/ref.findings \
	  -F $(RTL_SMALL) $(MACRO_STUBS) > $(GATE_DIR)/eq/ref.log 2>&1 \
	  || { tail -20 $(GATE_DIR)/eq/ref.log; echo "gate-eq: reference failed"; exit 1; }
	@grep -q . $(GATE_DIR)/eq/in/ref.v || { echo "gate-eq: empty reference"; exit 1; }
	@{ echo "input_paths:"; \
	  echo "  - ['in/ref.v', 'in/ref.v.boxes']"; \
	  echo "  - ['in/net.v', 'in/ref.v.boxes']"; \
	  echo "verilog_design1_top: 'cbf_top'"; \
	  echo "verilog_design2_top: 'cbf_top'"; \
	  echo "liberty_files: [$$(printf "'%s', " $(abspath $(GATE_LIBS)) | sed 's/, $$//')]"; \
	  echo "mode: replace"; \
	  echo "golden_x: dont_care"; \
	  echo "coarse_cells: true"; \
	  echo "clock: ['i_clk', 'i_frame_clk']"; \
	  echo "control_rule: off"; \
	  echo "hints: ['in/stages']"; \
	  echo "budget_wall_s: $(GATE_EQ_WALL)"; \
	  echo "threads: $(GATE_EQ_THREADS)"; \
	  echo "report_json: 'report.json'"; \
	  echo "log_file: 'eq.log'"; } > $(GATE_EQ_JOB)
	@echo "gate-eq: eqcheck, up to $(GATE_EQ_WALL) s (log $(GATE_DIR)/eq/eq.log)"
	@cd $(GATE_DIR)/eq && $(EQCHECK) --config job.yaml > run.out 2>&1; rc=$$?; \
	  tail -5 run.out; \
	  if [ $$rc -eq 0 ]; then echo "gate-eq: PASS (eqcheck exit 0)"; \
	  else echo "gate-eq: FAIL (eqcheck exit $$rc)"; exit 1; fi
