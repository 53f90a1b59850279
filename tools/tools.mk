# Tool commands of the flow, included by the Makefile

# Flow scripts and the platform's cell libraries, where the machine keeps them unless the
# environment names another place
FLOW_HOME ?= /opt/orfs/flow

# Simulator: compiles and runs in one step, exits 1 on $error or a failed assertion
SIM ?= poppy sim
# One thread for the run and one for the build, because a top-level case took a quarter less CPU
# time and less wall time this way than with the default threads
SIM_FLAGS ?= -Irtl/include --timescale 1ns/1ps --threads 1 --build-threads 1
# sim_run(top, seed, file lists and sources, plusargs)
sim_run = $(SIM) $(SIM_FLAGS) $(3) --top $(1) --seed $(2) $(4)
# sim_param(name, value): a top-level parameter of the simulated testbench
sim_param = -G$(1)=$(2)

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
TOOLS_NEEDED := poppy gatesyn eqcheck
.PHONY: tools-check
tools-check:
	@for tool in $(TOOLS_NEEDED); do \
	  command -v $$tool >/dev/null || { echo "missing tool: $$tool" >&2; exit 1; }; \
	done

# ---------------------------------------------------------------------------------------------
# Equivalence of a changed RTL copy with the original (mutants shown to be equivalent)

EQUIV_REF ?= gatesyn ref
EQUIV_SYNTH ?= gatesyn
EQUIV_CHECK ?= eqcheck
EQUIV_LIB_DIR ?= $(FLOW_HOME)/platforms/asap7/lib/NLDM
EQUIV_LIBS ?= $(addprefix $(EQUIV_LIB_DIR)/,asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
  asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
  asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib)
EQUIV_BUDGET_S ?= 300
equiv_empty :=
equiv_space := $(equiv_empty) $(equiv_empty)
equiv_comma := ,
equiv_lib_list = $(subst $(equiv_space),$(equiv_comma) ,$(strip $(patsubst %,'%',$(EQUIV_LIBS))))

# equiv_run(top, original sources, changed sources, folder): the original is the reference and the
# changed copy is synthesized, and both are compared after a reset on rst_ni, clocked by clk_i.
# The check runs inside the folder with its inputs one level below, and passes only on exit 0.
equiv_run = rm -rf $(4) && mkdir -p $(4)/in && \
  $(EQUIV_REF) --top $(1) -Irtl/include -o $(4)/in/golden.v $(2) > $(4)/ref.log 2>&1 && \
  $(EQUIV_SYNTH) --top $(1) $(addprefix --lib ,$(EQUIV_LIBS)) --same-polarity --threads 4 -Irtl/include \
    -o $(4)/in/candidate.v $(3) > $(4)/synth.log 2>&1 && \
  printf '%s\n' "input_paths:" "  - ['in/golden.v', 'in/golden.v.boxes']" "  - ['in/candidate.v']" \
    "verilog_design1_top: '$(1)'" "verilog_design2_top: '$(1)'" "liberty_files: [$(equiv_lib_list)]" \
    "mode: reset" "reset: {rst_ni: 0}" "reset_cycles: 2" "coarse_cells: true" "clock: ['clk_i']" \
    "golden_x: free" "budget_wall_s: $(EQUIV_BUDGET_S)" > $(4)/job.yaml && \
  cd $(4) && { $(EQUIV_CHECK) --config job.yaml > check.log 2>&1; status=$$?; \
    grep -m1 'Verdict:' check.log | sed 's/.*Verdict: //' | cut -c1-160; exit $$status; }

# ---------------------------------------------------------------------------------------------
# Netlist simulation with the platform's cell models, untimed

NETLIST_CELL_DIR ?= $(FLOW_HOME)/platforms/asap7/verilog/stdcell
NETLIST_CELLS ?= $(addprefix $(NETLIST_CELL_DIR)/,asap7sc7p5t_AO_RVT_TT_201020.v \
  asap7sc7p5t_INVBUF_RVT_TT_201020.v asap7sc7p5t_OA_RVT_TT_201020.v \
  asap7sc7p5t_SEQ_RVT_TT_220101.v asap7sc7p5t_SIMPLE_RVT_TT_201020.v empty.v)
# sim_define(name): a macro defined for every source
sim_define = -D$(1)
# netlist_sim_flags(module, start): start is x for unknown values, or random:N for random two-state
# values in every instance of module, drawn from seed N
netlist_sim_flags = -nospecify $(addprefix -v ,$(NETLIST_CELLS)) \
  $(if $(filter random:%,$(2)),--two-state=$(2) --two-state-module $(1), \
  $(if $(filter x,$(2)),,$(error netlist start $(2) is neither x nor random:N)))
