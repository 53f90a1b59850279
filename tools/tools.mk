# Tool commands of the flow, included by the Makefile

# Simulator: compiles and runs in one step, exits 1 on $error or a failed assertion
SIM ?= poppy sim
SIM_FLAGS ?= -Irtl/include --timescale 1ns/1ps
# sim_run(top, seed, file lists and sources, plusargs)
sim_run = $(SIM) $(SIM_FLAGS) $(3) --top $(1) --seed $(2) $(4)

# Design-rule read of the whole design by the synthesis tool
ELAB ?= gatesyn lint
ELAB_FLAGS ?= --rules chip --no-latches -Irtl/include $(addprefix --blackbox ,$(MACROS))
# elab_run(top, parameters, file list)
elab_run = $(ELAB) --top $(1) $(ELAB_FLAGS) $(2) -f $(3)
elab_param = -G $(1)=$(2)

# Synthesis
SYNTH ?= gatesyn
# synth_run(script, output folder, parameters)
synth_run = $(SYNTH) $(1) $(2) $(3)

# Tools that the checks need
TOOLS_NEEDED := poppy gatesyn
.PHONY: tools-check
tools-check:
	@for tool in $(TOOLS_NEEDED); do \
	  command -v $$tool >/dev/null || { echo "missing tool: $$tool" >&2; exit 1; }; \
	done
