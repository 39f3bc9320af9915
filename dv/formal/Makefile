# Stand-in bench for the mutant rows that a proof kills. scripts/mutants.py builds the bench binary
# of a row's unit in BUILD, and here that binary is a wrapper that runs the proof named by
# +test=<proof> against the rtl/ copy of the row.
ROOT := $(abspath ../..)
BUILD ?= $(ROOT)/build/formal/bench
TKD_RTL ?= $(ROOT)/rtl
PYTHON ?= python3
PROOF_TIMEOUT ?= 540

.PHONY: all
all:
	@echo "formal: give the path of the wrapper to make, as scripts/mutants.py does"

$(BUILD)/%:
	@mkdir -p $(dir $@)
	@printf '#!/bin/sh\nexec %s %s --mutant --timeout %s --rtl %s --build %s "$$@"\n' \
		"$(PYTHON)" "$(ROOT)/scripts/formal.py" "$(PROOF_TIMEOUT)" "$(abspath $(TKD_RTL))" \
		"$(abspath $(dir $@))/proof" > $@
	@chmod +x $@
