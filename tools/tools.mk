# Steps run by the team's synthesis tool; included by the top Makefile.

GATESYN ?= gatesyn
ELAB_TOPS ?= $(LINT_TOP)
MACRO_STUBS := $(wildcard syn/macros/*.v)

# Elaboration check: the whole design is read and any latch, combinational loop,
# undriven or multiply driven net is refused.
.PHONY: elab
elab:
	@set -e; for f in $(RTL_FULL) $(RTL_SMALL); do \
	  echo "elab $$f"; \
	  $(GATESYN) lint $(addprefix --top ,$(ELAB_TOPS)) --rules chip --no-latches --portable \
	    $(addprefix --ours ,$(MACRO_STUBS)) $(if $(MACRO_STUBS),--empty-blackboxes) -F $$f; \
	done

# The proof harnesses' properties as concurrent assertions in the simulator: each
# harness is driven at random under the proof's assumptions, and any failed
# assertion or missed state ends the run with an error.
POPPY ?= poppy
FORMAL_SIM_SEEDS ?= 1 2 3 4 5
FORMAL_SIM_PROOFS := $(patsubst formal/%_sim.f,%,$(wildcard formal/*_sim.f))
.PHONY: formal-sim
formal-sim:
	@mkdir -p $(BUILD)/formal-sim
	@set -e; for proof in $(FORMAL_SIM_PROOFS); do for seed in $(FORMAL_SIM_SEEDS); do \
	  log=$(BUILD)/formal-sim/$$proof.$$seed.log; \
	  if $(POPPY) sim -F formal/$${proof}_sim.f --top tb_$${proof}_check --seed $$seed > $$log 2>&1; then \
	    echo "PASS $$proof seed $$seed: $$(tail -2 $$log | tr '\n' ' ')"; \
	  else echo "FAIL $$proof seed $$seed (log $$log)"; tail -20 $$log; exit 1; fi; \
	done; done

# The top-level harness built and run in the second simulator, which takes the same
# options as Verilator. It is far slower than Verilator, so one small test runs here.
SIM2_TESTS ?= top_single
.PHONY: sim2
sim2:
	@set -e; for t in $(SIM2_TESTS); do \
	  dir=$(abspath $(BUILD))/sim2/$$t; mkdir -p $$dir; \
	  $(POPPY) verilate --binary --assert --timing -Wno-fatal -O2 -CFLAGS "-O1 -std=c++17 -I$(abspath dv/model)" \
	    -j $(JOBS) -Mdir $$dir -o Vtb --top-module tb_top_harness -F $(RTL_SMALL) -F $(SIM_MODELS) \
	    dv/top/tb_top_harness.sv dv/top/harness.cpp dv/unit/$$t/$$t.cpp $(MODEL_SRC) > $$dir/build.log 2>&1 \
	    || { tail -20 $$dir/build.log; exit 1; }; \
	  $$dir/Vtb +seed=1 > $$dir/run.log 2>&1 || { tail -20 $$dir/run.log; exit 1; }; \
	  grep "$$t:" $$dir/run.log | tail -1; \
	done

# Synthesis, layout and equivalence steps
-include $(filter-out tools/tools.mk,$(wildcard tools/*.mk))
