# Colonia-BF build and test targets

SHELL := /bin/bash
BUILD ?= build
JOBS ?= $(shell nproc)
PYTHON ?= python3

RTL_FULL := rtl/cbf.f
RTL_SMALL := rtl/cbf_small.f
LINT_TOP ?= cbf_top

VERILATOR ?= verilator
SLANG ?= slang
SIM_MODELS := dv/sim_models.f
VFLAGS := --assert --timing -Wall -Wno-fatal -O2 --x-assign unique --x-initial unique \
	-CFLAGS "-O1 -std=c++17 -I$(abspath dv/model)"

# Coverage builds count lines, branches and cover points. Such a build registers
# every point of every instance in one function, which took the compiler over 20
# minutes at full size. Splitting the functions avoids that.
COVERAGE ?=
ifneq ($(COVERAGE),)
VFLAGS += --coverage-line --coverage-user --output-split-cfuncs 500
endif

# A full-size build leaves several gigabytes of generated sources and objects, and
# a CI run holds about a hundred builds, so only the binary and its log are kept.
# KEEP_OBJECTS=1 keeps them for debugging.
KEEP_OBJECTS ?=

# Unit tests: dv/unit/NAME/files.f lists the testbench (paths relative to itself), tb_NAME is its top, every
# .cpp beside it and the reference model are linked in, and SIZES says which builds
# it runs at.
UNIT_DIRS := $(sort $(dir $(wildcard dv/unit/*/files.f)))
UNIT_NAMES := $(patsubst dv/unit/%/,%,$(UNIT_DIRS))
MODEL_SRC := $(wildcard dv/model/*.cpp)

.PHONY: all lint test elab accuracy coverage formal mutants clean help
all: lint test elab

help:
	@echo "targets: lint test elab accuracy coverage formal mutants unit-NAME (SIZE=full|small) clean"

# Lint: Verilator and slang on each shipped build
lint:
	@set -e; for f in $(RTL_FULL) $(RTL_SMALL); do \
	  echo "lint $$f"; \
	  $(VERILATOR) --lint-only -Wall --top-module $(LINT_TOP) -F $$f -F $(SIM_MODELS); \
	  $(SLANG) --top $(LINT_TOP) -F $$f -F $(SIM_MODELS) --error-limit 20 -Wextra -Werror=unused-but-set-variable; \
	done

# Self-checking unit and top-level tests
test:
	@bash dv/run_tests.sh $(BUILD) $(UNIT_NAMES)

# The image-quality ratio is a listed known failure: the budget exits 3 when only the
# ratio is missed, and anything else still fails.
accuracy:
	$(PYTHON) -m pytest -q -p no:cacheprovider dv/accuracy
	@$(PYTHON) dv/accuracy/budget.py; rc=$$?; \
	if [ $$rc -eq 3 ] && grep -qx accuracy dv/known_failures.txt; then \
	  echo "KNOWN-FAIL accuracy: image ratio below 40 dB (listed in dv/known_failures.txt)"; \
	else exit $$rc; fi

# Line and branch coverage over every test, merged. Coverage builds go to their own
# folder. The report exits 3 when only the target is missed.
coverage:
	@bash dv/coverage/run.sh $(abspath $(BUILD))/coverage $(UNIT_NAMES); rc=$$?; \
	if [ $$rc -eq 3 ] && grep -qx coverage dv/known_failures.txt; then \
	  echo "KNOWN-FAIL coverage: below target (listed in dv/known_failures.txt)"; \
	else exit $$rc; fi

# Proofs of the window controller and the acquisition ring
formal:
	@bash formal/prove.sh $(abspath $(BUILD))/formal

# Mutation check: each row of the mutant table on its own copy of the RTL, against the
# unit test named in the row
mutants:
	@bash dv/mutants/run.sh -b $(BUILD)

define unit_rule
$(BUILD)/$(2)/$(1)/Vtb_$(1): $$(wildcard dv/unit/$(1)/*) $$(wildcard rtl/*.sv rtl/*.f) $(MODEL_SRC) $$(wildcard dv/model/*.h dv/top/*)
	@mkdir -p $$(@D)
	$(VERILATOR) --binary $(VFLAGS) -j $(JOBS) -Mdir $$(@D) -o Vtb_$(1) \
	  --top-module tb_$(1) -F $(if $(filter small,$(2)),$(RTL_SMALL),$(RTL_FULL)) -F $(SIM_MODELS) \
	  -F dv/unit/$(1)/files.f $$(wildcard dv/unit/$(1)/*.cpp) $(MODEL_SRC) > $$(@D)/build.log 2>&1 \
	  || { tail -40 $$(@D)/build.log; exit 1; }
	$(if $(KEEP_OBJECTS),,@find $$(@D) -maxdepth 1 -type f \( -name '*.o' -o -name '*.a' -o -name '*.cpp' \
	  -o -name '*.h' -o -name '*.gch' -o -name '*.d' -o -name '*.mk' \) -delete)
endef
$(foreach n,$(UNIT_NAMES),$(foreach s,full small,$(eval $(call unit_rule,$(n),$(s)))))

SIZE ?= small
define unit_run_rule
unit-$(1): $(BUILD)/$(SIZE)/$(1)/Vtb_$(1)
	$$< +seed=1
endef
$(foreach n,$(UNIT_NAMES),$(eval $(call unit_run_rule,$(n))))

include tools/tools.mk

clean:
	rm -rf $(BUILD)
