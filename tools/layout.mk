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

PNR_QUBITS := $(shell echo $$(( $(call feedlines,$(PNR_BUILD)) * $(call qubits,$(PNR_BUILD)) )))
pnr_qubit_list := $(shell seq 0 $$(( $(PNR_QUBITS) - 1 )))

# pnr_unit(check, instance in aq_qcu, module, parameters of that instance): a unit that synthesis
# keeps whole with the ports of its text, so that each can be proved on its own
EQUIV_UNITS :=
pnr_unit = $(eval equiv_unit_$(1) := $(2) $(3) $(4))$(eval EQUIV_UNITS += $(1))

# Units, largest first so that their parallel checks end close together
$(call pnr_unit,ddc_bank,u_ddc_bank,aq_ddc_bank,$(PNR_PARAMS))
$(call pnr_unit,discriminator,u_discriminator,aq_discriminator,-G NUM_QUBITS=$(PNR_QUBITS))
$(call pnr_unit,integrator,u_integrator,aq_integrator,-G NUM_QUBITS=$(PNR_QUBITS))
$(call pnr_unit,tracker,u_tracker,aq_tracker,-G NUM_QUBITS=$(PNR_QUBITS))
$(call pnr_unit,regs,u_regs,aq_regs,$(PNR_PARAMS))
$(call pnr_unit,trace,u_trace,aq_trace,-G NUM_QUBITS=$(PNR_QUBITS))
$(call pnr_unit,result_stream,u_result_stream,aq_result_stream,-G NUM_QUBITS=$(PNR_QUBITS))
$(foreach q,$(pnr_qubit_list),$(call pnr_unit,engine$(q),g_qubit[$(q)].u_engine,aq_reset_engine,-G QUBIT=$(q)))
$(foreach q,$(pnr_qubit_list),$(call pnr_unit,lane$(q),g_qubit[$(q)].u_lane,aq_seq_lane,-G LANE=$(q)))
$(call pnr_unit,feedback,u_feedback,aq_feedback,-G NUM_QUBITS=$(PNR_QUBITS))
$(call pnr_unit,feedforward,u_feedforward,aq_feedforward,-G NUM_QUBITS=$(PNR_QUBITS))
$(call pnr_unit,group_ctrl,u_group_ctrl,aq_group_ctrl,-G NUM_QUBITS=$(PNR_QUBITS))
$(call pnr_unit,drive_if,u_drive_if,aq_drive_if,-G NUM_QUBITS=$(PNR_QUBITS))
$(call pnr_unit,readout_if,u_readout_if,aq_readout_if,-G NUM_QUBITS=$(PNR_QUBITS))
$(call pnr_unit,adc_if,u_adc_if,aq_adc_if,$(PNR_PARAMS))
$(call pnr_unit,timebase,u_timebase,aq_timebase)
$(call pnr_unit,rst_sync,u_rst_sync,aq_rst_sync)

PNR_UNITS := $(sort $(foreach unit,$(EQUIV_UNITS),$(word 2,$(equiv_unit_$(unit)))))
PNR_SOURCES := $(filter %.sv %.v,$(shell cat $(RTL_SYN)))

# Options of every synthesis of the build, that of a unit alone included
pnr_synth_flags = $(addprefix --lib ,$(PNR_LIBS)) $(foreach pattern,$(PNR_DONT_USE),--dont-use '$(pattern)') \
  --sdc $(PNR_SDC) --same-polarity --keep-power-up -Irtl/include

# Synthesis of the build for layout. Registers without a reset keep a flip-flop of their own
# wherever their first value can still be seen after the reset (--keep-power-up), so that the
# netlist matches the RTL from any power-up. Without it synthesis dropped or merged 2,280 such
# register bits, among them the low AXI address bits and the data into the record FIFO's macro,
# and the equivalence check found the netlist different where those first values reach a port or
# a macro pin.
$(PNR_NETLIST): $(PNR_SOURCES) $(RTL_SYN) $(PNR_SDC)
	rm -rf $(PNR_STAGES) && mkdir -p $(@D)
	TMPDIR=/tmp gatesyn --top aq_qcu $(pnr_synth_flags) $(addprefix --keep ,$(PNR_UNITS)) --in-place \
	  --threads $(PNR_THREADS) $(PNR_PARAMS) --stages $(PNR_STAGES) \
	  -o $@ -f $(RTL_SYN) > $(@D)/synth.log 2>&1 || { tail -20 $(@D)/synth.log; exit 1; }
	grep -E '^(Note|Warning): \[FLOW-04[0-9]\]' $(@D)/synth.log || true

# The flow starts from the netlist and SDC placed as its own synthesis results. A new netlist,
# SDC, configuration or flow script clears the earlier stages, because -o keeps make from redoing
# them.
$(PNR_RESULTS)/1_2_yosys.v: $(PNR_NETLIST) $(PNR_SDC) $(PNR_CONFIG) $(wildcard syn/*.tcl)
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
# Equivalence of the layout's netlists with the RTL, one unit at a time. Each unit's module in the
# netlist is compared with the reference of that unit under the parameters of its place, and the
# top's own logic with the units as black boxes, so that the whole design is covered. The macros
# are cells of their Liberty models, so they are compared at their pins. Each check runs in its own
# folder with the inputs one level below, on one thread, and passes only on exit 0.

EQUIV_NETLIST_DIR := $(BUILD)/equiv-$(PNR_BUILD)
EQUIV_NETLIST_BUDGET_S ?= 1800
EQUIV_JOBS ?= 3
equiv_macro_libs = $(addprefix --lib ,$(addprefix $(PNR_LIB_DIR)/,$(PNR_MACRO_LIBS)))
equiv_netlist_libs = $(subst $(equiv_space),$(equiv_comma) ,$(strip $(patsubst %,'%',$(PNR_LIBS))))

EQUIV_CHECKS := $(EQUIV_UNITS) glue

# equiv_job(folder, reference top, netlist top, hints, threads, further keys): the check after two
# cycles of reset on rst_ni, clocked by clk_i
equiv_job = printf '%s\n' "input_paths:" "  - ['in/golden.v', 'in/golden.v.boxes']" \
    "  - ['in/netlist.v', 'in/golden.v.boxes']" "verilog_design1_top: '$(2)'" "verilog_design2_top: '$(3)'" \
    "liberty_files: [$(equiv_netlist_libs)]" "mode: reset" "reset: {rst_ni: 0}" "reset_cycles: 2" \
    "coarse_cells: true" "clock: ['clk_i']" "golden_x: free" $(if $(4),"hints: ['$(4)']") \
    "threads: $(or $(5),1)" $(6) "budget_wall_s: $(EQUIV_NETLIST_BUDGET_S)" > $(1)/job.yaml

# equiv_check(folder): runs the job and keeps its exit status, time and verdict
equiv_check = cd $(1) && start=$$(date +%s) && \
  { eqcheck --config job.yaml > check.log 2>&1 && status=0 || status=$$?; } && \
  echo "$$status $$(( $$(date +%s) - start ))" > status && \
  { grep -m1 'Verdict:' check.log | sed 's/.*Verdict: //' > verdict || true; } && \
  echo "$(notdir $(1)): $$(cut -c1-160 verdict), exit $$status" && exit $$status

# Units whose check is guided by the stages of a synthesis of that unit alone, with the options of
# the build. The build of the whole design writes its stages flat, under the names of the top, so
# they cannot guide the check of one unit. A unit built alone sees other port times than in its
# place and can lead the search astray: with its stages the integrator took 658 s instead of 12 s
# and the DDC bank gave no answer in 30 minutes. The discriminator gave no answer without them.
EQUIV_GUIDED := discriminator

# equiv_unit(folder, netlist, unit)
equiv_unit = rm -rf $(1) && mkdir -p $(1)/in && \
  gatesyn ref --top $(word 2,$(equiv_unit_$(3))) $(wordlist 3,99,$(equiv_unit_$(3))) -Irtl/include \
    $(equiv_macro_libs) --findings $(1)/findings.txt -o $(1)/in/golden.v -f $(RTL_SYN) > $(1)/ref.log 2>&1 && \
  $(if $(filter $(3),$(EQUIV_GUIDED)),TMPDIR=/tmp gatesyn --top $(word 2,$(equiv_unit_$(3))) \
    $(wordlist 3,99,$(equiv_unit_$(3))) $(pnr_synth_flags) --stages $(1)/in/hints -o $(1)/guide.v \
    -f $(RTL_SYN) > $(1)/guide.log 2>&1 &&) \
  $(PYTHON) tools/equiv_split.py unit $(2) '$(word 1,$(equiv_unit_$(3)))' $(1)/in/netlist.v > $(1)/module && \
  $(call equiv_job,$(1),$(word 2,$(equiv_unit_$(3))),$$(cut -d' ' -f1 $(1)/module),$(if \
    $(filter $(3),$(EQUIV_GUIDED)),in/hints)) && \
  $(call equiv_check,$(1))

# equiv_glue(folder, netlist): the top's own logic, with every unit a box. The reset synchronizer
# is a box too, because inside the glue the pulse rule finds no partner for its last stage in the
# word register of the reference and gives no answer.
equiv_glue = rm -rf $(1) && mkdir -p $(1)/in && \
  gatesyn ref --top aq_qcu $(PNR_PARAMS) -Irtl/include $(equiv_macro_libs) \
    $(addprefix --blackbox ,$(PNR_UNITS)) --findings $(1)/findings.txt \
    -o $(1)/in/golden.v -f $(RTL_SYN) > $(1)/ref.log 2>&1 && \
  $(PYTHON) tools/equiv_split.py glue $(2) $(1)/in/golden.v $(1)/in/netlist.v > $(1)/module && \
  $(call equiv_job,$(1),aq_qcu,aq_qcu) && \
  $(call equiv_check,$(1))

# equiv_whole(folder, netlist): the whole design in one check, guided by the stages of the build,
# for a netlist that layout has flattened. The pulse rule is off, because in a flat netlist it
# finds no partner for the synchronizer's last stage and gives no answer, so glitches on clocks and
# resets go unchecked.
equiv_whole = rm -rf $(1) && mkdir -p $(1)/in && \
  gatesyn ref --top aq_qcu $(PNR_PARAMS) -Irtl/include $(equiv_macro_libs) --findings $(1)/findings.txt \
    -o $(1)/in/golden.v -f $(RTL_SYN) > $(1)/ref.log 2>&1 && \
  cp $(2) $(1)/in/netlist.v && cp -r $(PNR_STAGES) $(1)/in/hints && echo aq_qcu > $(1)/module && \
  $(call equiv_job,$(1),aq_qcu,aq_qcu,in/hints,$(EQUIV_JOBS),"control_rule: off") && \
  $(call equiv_check,$(1))

# equiv_summary(folder): one line for each check; fails unless every check ended with exit 0
equiv_summary = for check in $(EQUIV_CHECKS); do \
    set -- $$(cat $(1)/$$check/status 2>/dev/null || echo none -); \
    printf '%-14s exit %-4s %5s s  %-40s %s\n' $$check $$1 $$2 "$$(cat $(1)/$$check/module 2>/dev/null)" \
      "$$(cut -c1-60 $(1)/$$check/verdict 2>/dev/null)"; \
  done | tee $(1)/summary.txt && \
  awk '$$3 != "0" { bad = 1 } END { exit bad }' $(1)/summary.txt

.PHONY: equiv-synth equiv-routed equiv-routed-present equiv-routed-whole
equiv-synth-%: $(PNR_NETLIST)
	$(call equiv_unit,$(EQUIV_NETLIST_DIR)/synth/$*,$(PNR_NETLIST),$*)

equiv-synth-glue: $(PNR_NETLIST)
	$(call equiv_glue,$(EQUIV_NETLIST_DIR)/synth/glue,$(PNR_NETLIST))

equiv-synth: $(PNR_NETLIST)
	$(MAKE) --no-print-directory -k -j$(EQUIV_JOBS) $(addprefix equiv-synth-,$(EQUIV_CHECKS)) || true
	$(call equiv_summary,$(EQUIV_NETLIST_DIR)/synth)

# The router flattens the design unless the flow keeps the hierarchy, and a flat netlist has no
# units to compare
equiv-routed-present:
	test -f $(PNR_ROUTED) || { echo "no routed netlist $(PNR_ROUTED): run make pnr" >&2; exit 1; }
	grep -qE '^module aq_regs ?\(' $(PNR_ROUTED) || \
	  { echo "the routed netlist $(PNR_ROUTED) is flat, so its units cannot be compared" >&2; exit 1; }

equiv-routed-%: equiv-routed-present
	$(call equiv_unit,$(EQUIV_NETLIST_DIR)/routed/$*,$(PNR_ROUTED),$*)

equiv-routed-glue: equiv-routed-present
	$(call equiv_glue,$(EQUIV_NETLIST_DIR)/routed/glue,$(PNR_ROUTED))

equiv-routed: equiv-routed-present
	$(MAKE) --no-print-directory -k -j$(EQUIV_JOBS) $(addprefix equiv-routed-,$(EQUIV_CHECKS)) || true
	$(call equiv_summary,$(EQUIV_NETLIST_DIR)/routed)

# The routed netlist as a whole, with the pulse rule left out, because the flat netlist has no units
# and the rule finds no partner for the reset synchronizer's last stage in a flat reference
equiv-routed-whole:
	test -f $(PNR_ROUTED) || { echo "no routed netlist $(PNR_ROUTED): run make pnr" >&2; exit 1; }
	$(call equiv_whole,$(EQUIV_NETLIST_DIR)/routed-whole,$(PNR_ROUTED))

# ---------------------------------------------------------------------------------------------
# The routed netlist against the synthesized netlist that went into the layout, gate to gate. The
# layout keeps the names of registers, so each pairs by name with its own, and the check compares
# every pin of each pair, every output port and every macro pin in each cycle, from any power-up
# in which paired registers hold the same value, so no start value is assumed. The flow writes
# 6_final.v without its fill, tap and decap cells, which have no function. A register of the
# synthesized netlist without a partner passes only if the layout's own record lists it as removed
# because nothing reads it.

EQUIV_LAYOUT_DIR := $(EQUIV_NETLIST_DIR)/layout
EQUIV_LAYOUT_BUDGET_S ?= 600
EQUIV_LAYOUT_FAULTS := and-or invert-d

# equiv_layout_job(folder): registers paired and no mode named, which is the strict claim
equiv_layout_job = printf '%s\n' "input_paths: ['in/golden.v', 'in/netlist.v']" \
    "verilog_design1_top: 'aq_qcu'" "verilog_design2_top: 'aq_qcu'" "liberty_files: [$(equiv_netlist_libs)]" \
    "registers: paired" "clock: ['clk_i']" "threads: $(EQUIV_JOBS)" "report_json: report.json" \
    "budget_wall_s: $(EQUIV_LAYOUT_BUDGET_S)" > $(1)/job.yaml

# equiv_layout_inputs(folder, netlist): the synthesized netlist as golden and a copy of the other
equiv_layout_inputs = rm -rf $(1) && mkdir -p $(1)/in && cp $(PNR_NETLIST) $(1)/in/golden.v && \
  $(if $(2),cp $(2) $(1)/in/netlist.v &&) $(call equiv_layout_job,$(1))

# What became of registers in the layout, from the routed database
equiv_layout_record = printf '%s\n' $(foreach lib,$(PNR_LIBS),"read_liberty $(lib)") \
    "read_db $(CURDIR)/$(PNR_RESULTS)/6_final.odb" "write_register_changes registers.tsv" > $(1)/record.tcl && \
  (cd $(1) && $(PNR_EXE) -exit record.tcl > record.log 2>&1) || { tail -5 $(1)/record.log; exit 1; }

.PHONY: equiv-layout-present equiv-layout equiv-layout-faults
equiv-layout-present:
	test -f $(PNR_ROUTED) || { echo "no routed netlist $(PNR_ROUTED): run make pnr" >&2; exit 1; }
	cmp -s $(PNR_NETLIST) $(PNR_RESULTS)/1_2_yosys.v || \
	  { echo "$(PNR_ROUTED) was laid out from another synthesized netlist: run make pnr" >&2; exit 1; }

equiv-layout: equiv-layout-present
	$(call equiv_layout_inputs,$(EQUIV_LAYOUT_DIR),$(PNR_ROUTED))
	$(call equiv_check,$(EQUIV_LAYOUT_DIR))
	$(call equiv_layout_record,$(EQUIV_LAYOUT_DIR))
	cd $(EQUIV_LAYOUT_DIR) && $(PYTHON) $(CURDIR)/tools/equiv_routed.py registers in/golden.v in/netlist.v registers.tsv \
	  report.json | tee registers.txt

# A copy of the routed netlist with one gate changed must be found different (exit 1), so that a
# pass of equiv-layout is known to mean something
equiv-layout-fault-%: equiv-layout-present
	$(call equiv_layout_inputs,$(EQUIV_LAYOUT_DIR)-fault-$*)
	$(PYTHON) tools/equiv_routed.py fault $* $(PNR_ROUTED) $(EQUIV_LAYOUT_DIR)-fault-$*/in/netlist.v
	($(call equiv_check,$(EQUIV_LAYOUT_DIR)-fault-$*)) && status=0 || status=$$?; \
	  test $$status -eq 1 || { echo "the planted fault $* was not found (exit $$status)" >&2; exit 1; }

equiv-layout-faults: $(addprefix equiv-layout-fault-,$(EQUIV_LAYOUT_FAULTS))
