# Layout and netlist equivalence, included by the Makefile

# Build laid out: feedlines x qubits per feedline
PNR_BUILD ?= 1x4
PNR_DIR ?= $(BUILD)/pnr$(if $(filter-out 1x4,$(PNR_BUILD)),-$(PNR_BUILD))
PNR_EXE ?= /usr/local/bin/laypnr
PNR_THREADS ?= 4
PNR_CONFIG := syn/config.mk
PNR_SDC := syn/constraints.sdc
PNR_NETLIST := $(PNR_DIR)/synth/aq_qcu.v
PNR_STAGES := $(PNR_DIR)/synth/stages
PNR_RESULTS := $(PNR_DIR)/results/asap7/aq_qcu/base
PNR_ROUTED := $(PNR_RESULTS)/6_final.v

# Slow-corner cells, macros last; the first library sets the units
PNR_LIB_DIR ?= $(FLOW_HOME)/platforms/asap7/lib/NLDM
PNR_CELL_LIBS := asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz \
  asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
  asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib
PNR_MACRO_LIBS := $(addsuffix .lib,$(MACROS))
PNR_LIBS := $(addprefix $(PNR_LIB_DIR)/,$(PNR_CELL_LIBS) $(PNR_MACRO_LIBS))

# The platform's DONT_USE_CELLS, so that synthesis picks no cell the router may not use
PNR_DONT_USE := *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*

PNR_PARAMS = -G NUM_FEEDLINES=$(call feedlines,$(PNR_BUILD)) -G QUBITS_PER_FEEDLINE=$(call qubits,$(PNR_BUILD))

# Units kept whole with the ports of their text, so that each can be proved on its own
PNR_UNITS := aq_rst_sync aq_regs aq_timebase aq_adc_if aq_ddc_bank aq_integrator aq_discriminator \
  aq_feedback aq_seq_lane aq_reset_engine aq_group_ctrl aq_drive_if aq_result_stream
PNR_SOURCES := $(filter %.sv %.v,$(shell cat $(RTL_SYN)))

# Options of every synthesis of the build, that of a unit alone included
pnr_synth_flags = $(addprefix --lib ,$(PNR_LIBS)) $(foreach pattern,$(PNR_DONT_USE),--dont-use '$(pattern)') \
  --sdc $(PNR_SDC) --same-polarity --keep-power-up -Irtl/include

# Synthesis of the build for layout. Registers without a reset keep a flip-flop of their own
# wherever their first value can still be seen after the reset (--keep-power-up), so that the
# netlist matches the RTL from any power-up. Without it synthesis took 2,280 such register bits
# for constants or merged them, among them the low AXI address bits and the data into the record
# FIFO's macro, and the equivalence check found the netlist different where those first values
# reach a port or a macro pin.
$(PNR_NETLIST): $(PNR_SOURCES) $(RTL_SYN) $(PNR_SDC)
	rm -rf $(PNR_STAGES) && mkdir -p $(@D)
	TMPDIR=/tmp gatesyn --top aq_qcu $(pnr_synth_flags) $(addprefix --keep ,$(PNR_UNITS)) --in-place \
	  --threads $(PNR_THREADS) $(PNR_PARAMS) --stages $(PNR_STAGES) \
	  -o $@ -f $(RTL_SYN) > $(@D)/synth.log 2>&1 || { tail -20 $(@D)/synth.log; exit 1; }
	grep -E '^(Note|Warning): \[FLOW-04[0-9]\]' $(@D)/synth.log || true

# The flow starts from the netlist and SDC placed as its own synthesis results. A new netlist,
# SDC or configuration clears the earlier stages, because -o keeps make from redoing them.
$(PNR_RESULTS)/1_2_yosys.v: $(PNR_NETLIST) $(PNR_SDC) $(PNR_CONFIG) syn/corners.tcl syn/dont_use.tcl
	rm -rf $(foreach folder,results logs reports objects,$(PNR_DIR)/$(folder))
	mkdir -p $(@D)
	cp -p $(PNR_NETLIST) $@
	cp -p $(PNR_SDC) $(@D)/1_2_yosys.sdc

# pnr_flow(target): the stock flow on the router, from the placed netlist
pnr_flow = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/$(PNR_CONFIG) \
  WORK_HOME=$(CURDIR)/$(PNR_DIR) OPENROAD_EXE=$(PNR_EXE) NUM_CORES=$(PNR_THREADS) \
  SYNTH_NETLIST_FILES=$(CURDIR)/$(PNR_NETLIST) \
  -o $(CURDIR)/$(PNR_RESULTS)/1_2_yosys.v -o $(CURDIR)/$(PNR_RESULTS)/1_2_yosys.sdc $(1)

.PHONY: pnr-synth pnr-flow pnr-floorplan pnr-place pnr-cts pnr-cts-build
pnr-synth: $(PNR_NETLIST)

pnr-flow: $(PNR_RESULTS)/1_2_yosys.v
	$(call pnr_flow,finish) > $(PNR_DIR)/flow.log 2>&1 || { tail -30 $(PNR_DIR)/flow.log; exit 1; }
	@echo "synthesized netlist: $(PNR_NETLIST)"
	@echo "routed netlist: $(PNR_ROUTED)"

pnr-floorplan: $(PNR_RESULTS)/1_2_yosys.v
	$(call pnr_flow,floorplan) > $(PNR_DIR)/floorplan.log 2>&1 || { tail -30 $(PNR_DIR)/floorplan.log; exit 1; }

pnr-place: $(PNR_RESULTS)/1_2_yosys.v
	$(call pnr_flow,place) > $(PNR_DIR)/place.log 2>&1 || { tail -30 $(PNR_DIR)/place.log; exit 1; }

# The full build (CTS_BUILD) through the clock tree and the timing repair after it, with the timing
# at each corner written by the CTS step's hook and summed up by the report script
CTS_BUILD ?= 2x8

pnr-cts:
	$(MAKE) --no-print-directory PNR_BUILD=$(CTS_BUILD) pnr-cts-build

pnr-cts-build: $(PNR_RESULTS)/1_2_yosys.v
	$(call pnr_flow,POST_CTS_TCL=$(CURDIR)/syn/cts_corners.tcl cts) > $(PNR_DIR)/cts.log 2>&1 \
	  || { tail -30 $(PNR_DIR)/cts.log; exit 1; }
	$(PYTHON) syn/report.py --stage cts $(PNR_DIR) | tee $(PNR_DIR)/cts-summary.txt

# ---------------------------------------------------------------------------------------------
# Equivalence of the layout's netlists with the RTL. The macros are cells of their Liberty
# models, so they are compared at their pins. Each check runs in its own folder with the inputs
# one level below, and passes only on exit 0.

EQUIV_NETLIST_DIR := $(BUILD)/equiv-$(PNR_BUILD)
EQUIV_NETLIST_BUDGET_S ?= 3600
equiv_netlist_libs = $(subst $(equiv_space),$(equiv_comma) ,$(strip $(patsubst %,'%',$(PNR_LIBS))))

# equiv_netlist(folder, netlist, hints): reference from the RTL, then the check after a reset on
# rst_ni, clocked by clk_i. The routed netlist takes the synthesis stages as hints too, because
# layout renames no register.
equiv_netlist = rm -rf $(1) && mkdir -p $(1)/in && \
  gatesyn ref --top aq_qcu $(PNR_PARAMS) -Irtl/include $(addprefix --lib ,$(addprefix $(PNR_LIB_DIR)/,$(PNR_MACRO_LIBS))) \
    --findings $(1)/findings.txt -o $(1)/in/golden.v -f $(RTL_SYN) > $(1)/ref.log 2>&1 && \
  cp $(2) $(1)/in/netlist.v && \
  $(if $(3),cp -r $(3) $(1)/in/hints &&) \
  printf '%s\n' "input_paths:" "  - ['in/golden.v', 'in/golden.v.boxes']" "  - ['in/netlist.v', 'in/golden.v.boxes']" \
    "verilog_design1_top: 'aq_qcu'" "verilog_design2_top: 'aq_qcu'" "liberty_files: [$(equiv_netlist_libs)]" \
    "mode: reset" "reset: {rst_ni: 0}" "reset_cycles: 2" "coarse_cells: true" "clock: ['clk_i']" \
    "golden_x: free" "control_rule: off" $(if $(3),"hints: ['in/hints']") "threads: $(PNR_THREADS)" \
    "budget_wall_s: $(EQUIV_NETLIST_BUDGET_S)" > $(1)/job.yaml && \
  cd $(1) && { eqcheck --config job.yaml > check.log 2>&1; status=$$?; \
    grep -m1 'Verdict:' check.log | sed 's/.*Verdict: //' | cut -c1-160; \
    echo "equivalence checker exit $$status"; exit $$status; }

.PHONY: equiv-synth equiv-routed
equiv-synth: $(PNR_NETLIST)
	$(call equiv_netlist,$(EQUIV_NETLIST_DIR)/synth,$(CURDIR)/$(PNR_NETLIST),$(CURDIR)/$(PNR_STAGES))

equiv-routed:
	test -f $(PNR_ROUTED) || { echo "no routed netlist $(PNR_ROUTED): run make pnr" >&2; exit 1; }
	$(call equiv_netlist,$(EQUIV_NETLIST_DIR)/routed,$(CURDIR)/$(PNR_ROUTED),$(CURDIR)/$(PNR_STAGES))
