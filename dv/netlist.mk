# Netlist runs: the small 1 x 4 cases on the routed netlist, from unknown and from random values

NETLIST ?= $(BUILD)/pnr/results/asap7/aq_qcu/base/6_final.v
NETLIST_DIR := $(BUILD)/netlist
NETLIST_BUILD := 1x4
NETLIST_CASES := small_plain small_branch small_cond_reset small_barrier small_halt small_dec shelve_withhold \
  small_trace small_restart_second_halt
NETLIST_STARTS := x random
NETLIST_FILES := $(call sim_define,NETLIST) -f dv/netlist/tb_netlist.f dv/tb/tb_dpi.c $(NETLIST) \
  $(call top_sim_params,$(NETLIST_BUILD))
netlist_start = $(if $(filter random,$(1)),random:$(SEED),$(1))

.PHONY: netlist-present gen-netlist synth-netlist test-netlist test-netlist-x test-netlist-random

# A missing netlist fails the target rather than skipping it
netlist-present:
	@test -s $(NETLIST) || { echo "ERROR: no netlist at $(NETLIST)" \
	  "(run the layout, or set NETLIST to a 1 x 4 netlist of aq_qcu)" >&2; exit 1; }

gen-netlist:
	rm -rf $(NETLIST_DIR)/cases && mkdir -p $(NETLIST_DIR)/cases
	$(PYTHON) dv/model/aq_tlm.py $(addprefix dv/tests/cases/,$(addsuffix .yaml,$(NETLIST_CASES))) \
	  --out $(NETLIST_DIR)/cases > $(NETLIST_DIR)/gen.log

# netlist_rules(case, start): one run, timed, with its log in the netlist folder
define netlist_rules
.PHONY: test-netlist-$(1)-$(2)

test-netlist-$(1)-$(2): netlist-present gen-netlist
	mkdir -p $(NETLIST_DIR)/runs
	TIMEFORMAT='netlist $(1) from $(2): %0R s, CPU %0U s'; time { \
	  $$(call sim_run,tb_qcu,$(SEED),$(NETLIST_FILES) $$(call netlist_sim_flags,aq_qcu,$$(call netlist_start,$(2))),\
	    +case=$(NETLIST_DIR)/cases/$(1)) > $(NETLIST_DIR)/runs/$(1)-$(2).log 2>&1 \
	    || { tail -40 $(NETLIST_DIR)/runs/$(1)-$(2).log; exit 1; }; \
	  grep -q '^PASS ' $(NETLIST_DIR)/runs/$(1)-$(2).log \
	    || { echo "ERROR: no PASS line in $(NETLIST_DIR)/runs/$(1)-$(2).log" >&2; exit 1; }; }
endef

$(foreach c,$(NETLIST_CASES),$(foreach s,$(NETLIST_STARTS),$(eval $(call netlist_rules,$(c),$(s)))))

# Each start on its own: the runs from X take seconds, those from random values minutes
$(foreach s,$(NETLIST_STARTS),$(eval test-netlist-$(s): $(foreach c,$(NETLIST_CASES),test-netlist-$(c)-$(s))))

test-netlist: $(addprefix test-netlist-,$(NETLIST_STARTS))

# A 1 x 4 netlist from synthesis, to run before the layout exists:
# make synth-netlist, then make test-netlist NETLIST=build/netlist/synth/aq_qcu.v
SYNTH_THREADS ?= 3
synth-netlist:
	mkdir -p $(NETLIST_DIR)/synth
	SYNTH_THREADS=$(SYNTH_THREADS) TMPDIR=/tmp $(call synth_run,tools/synth.tcl,$(NETLIST_DIR)/synth,\
	  NUM_FEEDLINES=$(call feedlines,$(NETLIST_BUILD)) QUBITS_PER_FEEDLINE=$(call qubits,$(NETLIST_BUILD))) \
	  > $(NETLIST_DIR)/synth/synth.log 2>&1
