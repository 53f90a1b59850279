# Mutation check: each row of dv/mutants/table.tsv against its own test, rows in parallel, beside the
# equivalence proofs of the survivors that the table calls equivalent

MUTANTS_JOBS ?= $(shell nproc)
MUTANTS_TIMEOUT ?= 600
MUTANTS_DIR = $(BUILD)/mutants

# Proofs: the module compared for each row, and any context it is compared in. A context copies the
# logic that reads the changed module's outputs in the design, or the logic that drives its inputs.
MUTANTS_EQUIV := M14 M15
EQUIV_M14_TOP := aq_regs_ram_kernel_port
EQUIV_M14_CONTEXT := dv/mutants/equiv/aq_regs_ram_kernel_port.sv
EQUIV_M15_TOP := aq_regs_ram

# Proofs by the open tools where the equivalence check gave no answer (M12, M48). M13 and M20 change
# the same modules in ways the tests catch, and the same miters must find those differences. Macros
# named for a row are cut out and compared at their pins. M48's datapath is too wide for PDR, so its
# miter compares only acc_take, the wire of the changed line.
MUTANTS_PROVE := M12 M48 M82
EQUIV_M12_TOP := aq_regs_qubit_select
EQUIV_M12_CONTEXT := dv/mutants/equiv/aq_regs_qubit_select.sv
EQUIV_M48_TOP := aq_integrator_window
EQUIV_M48_CONTEXT := dv/mutants/equiv/aq_integrator_window.sv rtl/models/fakeram7_256x32.sv
EQUIV_M48_MACROS := fakeram7_256x32
EQUIV_M48_COMPARE := u_channel.acc_take
# M82 shifts the bisector's difference logically instead of arithmetically. The shift is at most 17,
# so the 16 bits kept all come from the 33-bit difference itself. Its miter compares a_q and its next
# stage, and M78, which the tests catch in that stage, is its control.
EQUIV_M82_TOP := aq_track_bisector
EQUIV_M82_COMPARE := a_q a_4_q
MUTANTS_CONTROL := M13 M20 M78
EQUIV_M13_TOP := aq_regs_qubit_select
EQUIV_M13_CONTEXT := dv/mutants/equiv/aq_regs_qubit_select.sv
EQUIV_M20_TOP := aq_integrator_window
EQUIV_M20_CONTEXT := $(EQUIV_M48_CONTEXT)
EQUIV_M20_MACROS := $(EQUIV_M48_MACROS)
EQUIV_M20_COMPARE := $(EQUIV_M48_COMPARE)
EQUIV_M78_TOP := aq_track_bisector
EQUIV_M78_COMPARE := $(EQUIV_M82_COMPARE)

# M55 changes when the engine's in-flight list loads its due copy, which the engine reads only with a
# pop. The equivalence check of the whole engine reports a difference even between two unchanged
# copies, and PDR gives no answer on the list, so a k-induction proof keeps the fault's copy beside
# the list, with the engine's issue spacing and cycle count, and shows that both copies agree at every
# pop. Its control task puts in the fault of M56, which the tests catch, and must fail.
MUTANTS_FV := M55
MUTANTS_FV_SBY_M55 := dv/mutants/equiv/inflight_due.sby

.PHONY: mutants mutants-rows mutants-equiv mutants-draw-list

mutants: mutants-rows mutants-equiv

# Under make -j the rows take their job slots from make, MUTANTS_JOBS at most
mutants-rows:
	$(PYTHON) dv/mutants/run.py --build $(MUTANTS_DIR) -j $(MUTANTS_JOBS) --timeout $(MUTANTS_TIMEOUT)

mutants-equiv: $(addprefix mutants-equiv-,$(MUTANTS_EQUIV)) $(addprefix mutants-prove-,$(MUTANTS_PROVE)) \
  $(addprefix mutants-control-,$(MUTANTS_CONTROL)) $(addprefix mutants-fv-,$(MUTANTS_FV))

mutants-equiv-%:
	@$(PYTHON) dv/mutants/run.py --build $(MUTANTS_DIR)/equiv-rtl --prepare $*
	@echo "$*: $(EQUIV_$*_TOP)"
	@$(call equiv_run,$(EQUIV_$*_TOP),-f $(RTL_SYN) $(EQUIV_$*_CONTEXT),\
	  -f $(MUTANTS_DIR)/equiv-rtl/$*/rtl/aq_syn.f $(EQUIV_$*_CONTEXT),$(MUTANTS_DIR)/equiv/$*)

# mutants_prove(id, extra options)
mutants_prove = $(PYTHON) dv/mutants/run.py --build $(MUTANTS_DIR)/equiv-rtl --prepare $(1) && \
  $(PYTHON) dv/mutants/equiv/prove.py --top $(EQUIV_$(1)_TOP) --context $(EQUIV_$(1)_CONTEXT) \
    --golden $(RTL_SYN) --candidate $(MUTANTS_DIR)/equiv-rtl/$(1)/rtl/aq_syn.f \
    $(if $(EQUIV_$(1)_MACROS),--boxes $(EQUIV_$(1)_MACROS)) \
    $(if $(EQUIV_$(1)_COMPARE),--compare $(EQUIV_$(1)_COMPARE)) --work $(MUTANTS_DIR)/prove/$(1) $(2)

mutants-prove-%:
	@$(call mutants_prove,$*)

mutants-control-%:
	@$(call mutants_prove,$*,--expect-differ)

mutants-fv-%:
	@rm -rf $(MUTANTS_DIR)/fv/$* && mkdir -p $(MUTANTS_DIR)/fv/$*
	@TMPDIR=/tmp sby -d $(MUTANTS_DIR)/fv/$*/prove $(MUTANTS_FV_SBY_$*) prove > $(MUTANTS_DIR)/fv/$*/prove.log \
	  && echo "$*: equal at every pop, $$(grep -o 'Elapsed clock time.*' $(MUTANTS_DIR)/fv/$*/prove.log)" \
	  || { echo "$*: proof failed or undecided, see $(MUTANTS_DIR)/fv/$*/prove.log"; exit 1; }
	@status=0; TMPDIR=/tmp sby -d $(MUTANTS_DIR)/fv/$*/control $(MUTANTS_FV_SBY_$*) control \
	  > $(MUTANTS_DIR)/fv/$*/control.log || status=$$?; \
	  if [ $$status -eq 2 ]; then echo "$*: control fails, as it must"; \
	  else echo "$*: control does not fail, so the proof shows nothing"; exit 1; fi

# Candidate lines of the draw, with the faults that apply to each
mutants-draw-list:
	$(PYTHON) dv/mutants/draw.py --list
