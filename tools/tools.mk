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
