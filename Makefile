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

# The compiler cache serves the many builds that share most of their sources (the
# simulator's runtime, the model, the units a mutant leaves alone). Its folder does
# not follow BUILD, so that the mutants' own build folders share it.
OBJCACHE ?= $(notdir $(shell command -v ccache))
CCACHE_DIR ?= $(CURDIR)/build/ccache
export OBJCACHE CCACHE_DIR

# A full-size build leaves several gigabytes of generated sources and objects, and
# a CI run holds about a hundred builds, so only the binary and its log are kept.
# KEEP_OBJECTS=1 keeps them for debugging.
KEEP_OBJECTS ?=

# Unit tests: dv/unit/NAME/files.f lists the testbench (paths relative to itself),
# tb_NAME is its top, and every .cpp beside it, the reference model and the report of
# a stop by the wall-clock limit are linked in.
# The top-level tests dv/unit/top_*/ share one testbench per size, Vtb_top, which
# links every top_*.cpp and runs the test named by +test=NAME. SIZES says which
# builds a test runs at.
UNIT_NAMES := $(filter-out top_%,$(patsubst dv/unit/%/,%,$(sort $(dir $(wildcard dv/unit/*/files.f)))))
TOP_NAMES := $(patsubst dv/unit/%/,%,$(sort $(dir $(wildcard dv/unit/top_*/top_*.cpp))))
TEST_NAMES := $(sort $(UNIT_NAMES) $(TOP_NAMES))
MODEL_SRC := $(wildcard dv/model/*.cpp)
TOP_SRC := dv/top/harness.cpp $(wildcard dv/unit/top_*/top_*.cpp)
BENCH_DEPS := $(wildcard rtl/*.sv rtl/*.f dv/cover/* dv/sim_models/* dv/model/*.h) $(MODEL_SRC)

.PHONY: all lint test test-full elab accuracy coverage formal mutants clean help
all: lint test elab

help:
	@echo "targets: lint boundaries test test-full elab accuracy accuracy-large accuracy-rtl coverage formal mutants unit-NAME (SIZE=full|small) clean"

# Lint: Verilator and slang on each shipped build
lint:
	@set -e; for f in $(RTL_FULL) $(RTL_SMALL); do \
	  echo "lint $$f"; \
	  $(VERILATOR) --lint-only -Wall --top-module $(LINT_TOP) -F $$f -F $(SIM_MODELS); \
	  $(SLANG) --top $(LINT_TOP) -F $$f -F $(SIM_MODELS) --error-limit 20 -Wextra -Werror=unused-but-set-variable; \
	done

# Paths between units with logic in two units, which unit-by-unit synthesis at full
# size would not time whole (syn/unit_boundaries.py, on the reduced build)
.PHONY: boundaries
boundaries:
	$(PYTHON) syn/unit_boundaries.py --list $(RTL_SMALL)

# Self-checking unit and top-level tests. At full size only the tests of
# dv/ci_full.txt run here, their first seed; test-full runs every other full-size seed.
test:
	@bash dv/run_tests.sh $(BUILD) $(TEST_NAMES)

test-full:
	@bash dv/run_tests.sh -f $(BUILD) $(TEST_NAMES)

# The budget exits 3 when only the image ratio is missed, which passes only while
# accuracy is listed in dv/known_failures.txt; anything else fails. ACCURACY_JOBS
# spreads the configurations of the range over that many processes.
ACCURACY_JOBS ?= 1
accuracy:
	$(PYTHON) -m pytest -q -p no:cacheprovider dv/accuracy
	@$(PYTHON) dv/accuracy/budget.py --jobs $(ACCURACY_JOBS); rc=$$?; \
	if [ $$rc -eq 3 ] && grep -qx accuracy dv/known_failures.txt; then \
	  echo "KNOWN-FAIL accuracy: image ratio below 40 dB (listed in dv/known_failures.txt)"; \
	else exit $$rc; fi

# The largest configurations of the operating range (32 angles, 4,096 rows), which
# take several minutes, so they stay out of CI. Exit codes as for accuracy.
.PHONY: accuracy-large
accuracy-large:
	@$(PYTHON) dv/accuracy/budget.py --set large --jobs $(ACCURACY_JOBS); rc=$$?; \
	if [ $$rc -eq 3 ] && grep -qx accuracy-large dv/known_failures.txt; then \
	  echo "KNOWN-FAIL accuracy-large: image ratio below 40 dB (listed in dv/known_failures.txt)"; \
	else exit $$rc; fi

# Line and branch coverage over every test, merged. Coverage builds go to their own
# folder. The report exits 3 when only the target is missed.
coverage:
	@bash dv/coverage/run.sh $(abspath $(BUILD))/coverage $(TEST_NAMES); rc=$$?; \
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

# Verilator concatenates its C++ into one file per build job. At full size such a
# file held the compiler for minutes at several gigabytes, so full-size builds
# compile every file on its own, at about 300 MB each and about the same CPU time.
OUTPUT_GROUPS_small = $(JOBS)
OUTPUT_GROUPS_full = 0

# The full-size top-level model runs on TOP_THREADS threads, to shorten the longest
# run of make test (top_compound at full size)
TOP_THREADS ?= 2
TOP_VFLAGS_full = $(if $(filter-out 1,$(TOP_THREADS)),--threads $(TOP_THREADS))

# Verilate and compile one testbench: $(1) top module, $(2) size, $(3) its own sources.
# The compile runs after Verilator has exited, because at full size Verilator holds
# 5 to 6 GB until it ends.
define bench_recipe
	@mkdir -p $(@D)
	@start=$$(date +%s); \
	{ $(VERILATOR) --cc --exe --main $(VFLAGS) --output-groups $(OUTPUT_GROUPS_$(2)) -j $(JOBS) \
	    -Mdir $(@D) -o $(@F) --top-module $(1) \
	    -F $(if $(filter small,$(2)),$(RTL_SMALL),$(RTL_FULL)) -F $(SIM_MODELS) $(3) $(MODEL_SRC) \
	  && $(MAKE) -C $(@D) -f V$(1).mk -j $(JOBS); } > $(@D)/build.log 2>&1 \
	  || { tail -40 $(@D)/build.log; exit 1; }; \
	echo "built in $$(( $$(date +%s) - start )) s with $(JOBS) jobs" >> $(@D)/build.log
	$(if $(KEEP_OBJECTS),,@find $(@D) -maxdepth 1 -type f \( -name '*.o' -o -name '*.a' -o -name '*.cpp' \
	  -o -name '*.h' -o -name '*.gch' -o -name '*.d' -o -name '*.mk' \) -delete)
endef

define unit_rule
$(BUILD)/$(2)/$(1)/Vtb_$(1): $$(wildcard dv/unit/$(1)/*) dv/unit/stop_time.cpp $(BENCH_DEPS)
	$$(call bench_recipe,tb_$(1),$(2),-F dv/unit/$(1)/files.f $$(wildcard dv/unit/$(1)/*.cpp) dv/unit/stop_time.cpp)
endef
$(foreach n,$(UNIT_NAMES),$(foreach s,full small,$(eval $(call unit_rule,$(n),$(s)))))

define top_rule
$(BUILD)/$(1)/top/Vtb_top: $(TOP_SRC) $(wildcard dv/top/* dv/accuracy/*.h) $(BENCH_DEPS)
	$$(call bench_recipe,tb_top_harness,$(1),$(TOP_VFLAGS_$(1)) dv/top/tb_top_harness.sv $(TOP_SRC))
endef
$(foreach s,full small,$(eval $(call top_rule,$(s))))

SIZE ?= small
define unit_run_rule
unit-$(1): $(BUILD)/$(SIZE)/$(1)/Vtb_$(1)
	$$< +seed=1
endef
$(foreach n,$(UNIT_NAMES),$(eval $(call unit_run_rule,$(n))))

define top_run_rule
unit-$(1): $(BUILD)/$(SIZE)/top/Vtb_top
	$$< +test=$(1) +seed=1
endef
$(foreach n,$(TOP_NAMES),$(eval $(call top_run_rule,$(n))))

include tools/tools.mk

clean:
	rm -rf $(BUILD)

# A variable's value, for the scripts
print-%:
	@echo $($*)

# Image quality measured on the full-size RTL: the accuracy scenes through the block,
# checked bit for bit against both models. Simulating every scene takes many minutes,
# so this target stays out of CI. ACCURACY_RTL_ONLY names the scenes to run
# (rtl_image.py --list prints them).
ACCURACY_RTL_JOBS ?= 1
ACCURACY_RTL_ONLY ?=
.PHONY: accuracy-rtl
accuracy-rtl: $(BUILD)/full/top/Vtb_top
	$(PYTHON) dv/accuracy/rtl_image.py --sim $(abspath $<) --build $(abspath $(BUILD))/accuracy-rtl \
	  --jobs $(ACCURACY_RTL_JOBS) $(if $(ACCURACY_RTL_ONLY),--only $(ACCURACY_RTL_ONLY))
