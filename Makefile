# Autun-QCU build and checks

SHELL := /bin/bash
.SHELLFLAGS := -eo pipefail -c
.DEFAULT_GOAL := ci

BUILD := build
SEED ?= 1
MACROS := fakeram7_256x32 fakeram7_256x256 fakeram_256x64 fakeregfile_128x64
RTL_SIM := rtl/aq_rtl.f
RTL_SYN := rtl/aq_syn.f
PYTHON ?= python3

include tools/tools.mk

# Shipped builds: feedlines x qubits per feedline
BUILDS := 2x8 1x4
feedlines = $(word 1,$(subst x, ,$(1)))
qubits = $(word 2,$(subst x, ,$(1)))

VERILATOR ?= verilator
VERILATOR_FLAGS := --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style --x-assign unique --x-initial unique \
  -Irtl/include --timescale 1ns/1ps --build-jobs 4
VERILATOR_BUILD_FLAGS := $(VERILATOR_FLAGS) -CFLAGS -O0
# The top-level testbench runs long enough that -O1 pays for its slower compile several times over.
# We optimize only the per-cycle code (OPT_FAST) and leave the start-up code at -O0, because at -O1
# the coverage build's largest start-up file took over 20 minutes to compile on its own.
VERILATOR_TOP_FLAGS := $(VERILATOR_FLAGS) -MAKEFLAGS OPT_FAST=-O1
SLANG ?= slang

.PHONY: ci lint elab test synth doc clean

# Lint: Verilator and slang on every shipped build
lint: $(addprefix lint-,$(BUILDS))

lint-%:
	$(VERILATOR) --lint-only -Wall -Irtl/include -f $(RTL_SIM) --top-module aq_qcu \
	  -GNUM_FEEDLINES=$(call feedlines,$*) -GQUBITS_PER_FEEDLINE=$(call qubits,$*)
	$(SLANG) -q -Irtl/include -f $(RTL_SIM) --top aq_qcu \
	  -G NUM_FEEDLINES=$(call feedlines,$*) -G QUBITS_PER_FEEDLINE=$(call qubits,$*)

# Elaboration by synthesis: no latch, loop, undriven or multiply driven net
elab: $(addprefix elab-,$(BUILDS))

elab-%:
	$(call elab_run,aq_qcu,$(call elab_param,NUM_FEEDLINES,$(call feedlines,$*)) \
	  $(call elab_param,QUBITS_PER_FEEDLINE,$(call qubits,$*)),$(RTL_SIM))

# Specification builds without warnings
doc:
	$(PYTHON) -m docutils --halt=warning doc/interface.rst /dev/null
	$(PYTHON) -m docutils --halt=warning doc/design_review.rst /dev/null
	$(PYTHON) -m docutils --halt=warning README.rst /dev/null

# Full-size synthesis at the slow corner
synth:
	mkdir -p $(BUILD)/syn
	TMPDIR=/tmp $(call synth_run,tools/synth.tcl,$(BUILD)/syn) | tee $(BUILD)/syn/synth.log

# Layout of the 1 x 4 build and its equivalence checks, not part of CI
include tools/layout.mk

.PHONY: pnr equiv
pnr: pnr-flow
	$(PYTHON) syn/report.py $(PNR_DIR) | tee $(PNR_DIR)/summary.txt

equiv: equiv-synth equiv-layout equiv-layout-faults

include dv/tests.mk
include dv/netlist.mk
include dv/mutants/mutants.mk
include dv/bugs/bugs.mk
include dv/formal/formal.mk
include dv/coverage/coverage.mk

# The top-level testbench builds gate most of the runs, the feedforward and engine unit builds
# take up to ten minutes each, and the proofs and mutant rows are the longest chains, so make
# starts those first
CI_LONG_UNITS := feedforward engine
ci: $(foreach b,$(BUILDS),$(call top_binary,$(b)) $(call cov_top_binary,$(b))) \
  $(foreach t,$(CI_LONG_UNITS),$(COV_VL)/$(t)/$(TEST_$(t)_TOP) $(VL_DIR)/$(t)/$(TEST_$(t)_TOP)) \
  formal mutants test-bugs lint elab doc test coverage

clean:
	rm -rf $(BUILD)
