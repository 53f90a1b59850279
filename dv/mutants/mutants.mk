# Mutation check: each row of dv/mutants/table.tsv against its own test, rows in parallel, after the
# equivalence proofs of the survivors that the table calls equivalent

MUTANTS_JOBS ?= $(shell nproc)
MUTANTS_TIMEOUT ?= 600
MUTANTS_DIR = $(BUILD)/mutants

# Proofs: the module compared for each row, and any context it is compared in. A context copies the
# logic that reads the changed module's outputs in the design.
MUTANTS_EQUIV := M14 M15
EQUIV_M14_TOP := aq_regs_ram_kernel_port
EQUIV_M14_CONTEXT := dv/mutants/equiv/aq_regs_ram_kernel_port.sv
EQUIV_M15_TOP := aq_regs_ram

# Proofs by the open tools where the equivalence check gave no answer (M12). M13 changes the same
# module in a way the tests catch, and the same miter must find that difference.
MUTANTS_PROVE := M12
EQUIV_M12_TOP := aq_regs_qubit_select
EQUIV_M12_CONTEXT := dv/mutants/equiv/aq_regs_qubit_select.sv
MUTANTS_CONTROL := M13
EQUIV_M13_TOP := aq_regs_qubit_select
EQUIV_M13_CONTEXT := dv/mutants/equiv/aq_regs_qubit_select.sv

.PHONY: mutants mutants-equiv mutants-draw-list

# The proofs first, then every row of the table
mutants: mutants-equiv
	$(PYTHON) dv/mutants/run.py --build $(MUTANTS_DIR) -j $(MUTANTS_JOBS) --timeout $(MUTANTS_TIMEOUT)

mutants-equiv: $(addprefix mutants-equiv-,$(MUTANTS_EQUIV)) $(addprefix mutants-prove-,$(MUTANTS_PROVE)) \
  $(addprefix mutants-control-,$(MUTANTS_CONTROL))

mutants-equiv-%:
	@$(PYTHON) dv/mutants/run.py --build $(MUTANTS_DIR)/equiv-rtl --prepare $*
	@echo "$*: $(EQUIV_$*_TOP)"
	@$(call equiv_run,$(EQUIV_$*_TOP),-f $(RTL_SYN) $(EQUIV_$*_CONTEXT),\
	  -f $(MUTANTS_DIR)/equiv-rtl/$*/rtl/aq_syn.f $(EQUIV_$*_CONTEXT),$(MUTANTS_DIR)/equiv/$*)

# mutants_prove(id, extra options)
mutants_prove = $(PYTHON) dv/mutants/run.py --build $(MUTANTS_DIR)/equiv-rtl --prepare $(1) && \
  $(PYTHON) dv/mutants/equiv/prove.py --top $(EQUIV_$(1)_TOP) --context $(EQUIV_$(1)_CONTEXT) \
    --golden $(RTL_SYN) --candidate $(MUTANTS_DIR)/equiv-rtl/$(1)/rtl/aq_syn.f \
    --work $(MUTANTS_DIR)/prove/$(1) $(2)

mutants-prove-%:
	@$(call mutants_prove,$*)

mutants-control-%:
	@$(call mutants_prove,$*,--expect-differ)

# Candidate lines of the draw, with the faults that apply to each
mutants-draw-list:
	$(PYTHON) dv/mutants/draw.py --list
