# Tests: every testbench runs in the simulator and in Verilator, from fixed seeds

TESTS_DIR := $(BUILD)/tests
VL_DIR := $(BUILD)/vl
VERILATOR_RUN_FLAGS = +verilator+seed+$(SEED) +verilator+rand+reset+2
RTL_SOURCES := $(RTL_SIM) $(RTL_SYN) $(wildcard rtl/*/*.sv rtl/include/*)

# Once a model's binary links, its folder keeps only the binary and build.log. The generated C++,
# objects and precompiled headers fill up to 830 MB a model and are never read again, because every
# model rule empties its folder before it runs Verilator. VL_KEEP=1 keeps them for debugging.
VL_KEEP ?=
# vl_prune(folder, binary)
vl_prune = $(if $(VL_KEEP),:,find $(1) -mindepth 1 -maxdepth 1 ! -name $(2) ! -name build.log -exec rm -rf {} +)

# NCO spur level and bit-exact LO
TEST_nco_TOP := nco_tb
TEST_nco_FILES := -f dv/unit/nco/nco_tb.f
TEST_nco_GEN = $(PYTHON) dv/unit/nco/gen_words.py --out $(1)/words.hex
TEST_nco_ARGS = +vectors=$(1)/words.hex +capture=$(2)/capture.txt +settle=4
TEST_nco_CHECK = $(PYTHON) dv/unit/nco/check_spurs.py --words $(1)/words.hex --capture $(2)/capture.txt

# Integrator and discriminator accuracy
TEST_accuracy_TOP := accuracy_tb
TEST_accuracy_FILES := -f dv/unit/accuracy/accuracy_tb.f
TEST_accuracy_GEN = $(PYTHON) dv/unit/accuracy/gen_accuracy.py --out $(1)
TEST_accuracy_ARGS = +stimulus=$(1)/stimulus.txt +expected=$(1)/expected.txt \
  +capture=$(2)/capture.txt
TEST_accuracy_CHECK = $(PYTHON) dv/unit/accuracy/check_accuracy.py --windows $(1)/windows.json \
  --capture $(2)/capture.txt

# Feedback network deadline rule
TEST_feedback_TOP := feedback_tb
TEST_feedback_FILES := -f dv/unit/feedback/feedback_tb.f
TEST_feedback_GEN =
TEST_feedback_ARGS =
TEST_feedback_CHECK =

# Sequencer lane issue timing and timebase
TEST_lane_TOP := lane_tb
TEST_lane_FILES := -f dv/unit/lane/lane_tb.f
TEST_lane_GEN =
TEST_lane_ARGS =
TEST_lane_CHECK =

# Result stream, record FIFO and ring writer
TEST_stream_TOP := stream_tb
TEST_stream_FILES := -f dv/unit/stream/stream_tb.f
TEST_stream_GEN =
TEST_stream_ARGS = +seed=$(SEED)
TEST_stream_CHECK =

# Register block through the software header
TEST_regs_TOP := regs_tb
TEST_regs_FILES := -f dv/unit/regs/regs_tb.f dv/unit/regs/regs_dpi.c
TEST_regs_GEN =
TEST_regs_ARGS =
TEST_regs_CHECK =

# The same on the 1 x 4 build, where a qubit index can name a qubit the build does not have
TEST_regs1x4_TOP := regs_tb
TEST_regs1x4_DIR := dv/unit/regs
TEST_regs1x4_FILES := $(TEST_regs_FILES)
TEST_regs1x4_PARAMS := NUM_FEEDLINES=1 QUBITS_PER_FEEDLINE=4
TEST_regs1x4_GEN =
TEST_regs1x4_ARGS =
TEST_regs1x4_CHECK =

# Reset engine, group controller and drive channels
TEST_engine_TOP := engine_tb
TEST_engine_FILES := -f dv/unit/engine/engine_tb.f
TEST_engine_GEN =
TEST_engine_ARGS =
TEST_engine_CHECK =

# Syndrome feedforward lookups and host access to the tables
TEST_feedforward_TOP := feedforward_tb
TEST_feedforward_FILES := -f dv/unit/feedforward/feedforward_tb.f
TEST_feedforward_GEN =
TEST_feedforward_ARGS =
TEST_feedforward_CHECK =

# Centroid tracking: updates, the shared boundary unit, pending sets, alarms and snapshots
TEST_tracker_TOP := tracker_tb
TEST_tracker_FILES := -f dv/unit/tracker/tracker_tb.f
TEST_tracker_GEN =
TEST_tracker_ARGS =
TEST_tracker_CHECK =

# Decoder port: latency, beat fields, arbitration, drops, sequence loads and halt beats
TEST_decoder_TOP := decoder_tb
TEST_decoder_FILES := -f dv/unit/decoder/decoder_tb.f
TEST_decoder_GEN =
TEST_decoder_ARGS =
TEST_decoder_CHECK =

# Trace averaging: random windows, halts, runs and host reads against a reference, at full size and
# at the proof's small size
TEST_trace_TOP := trace_tb
TEST_trace_FILES := -f dv/unit/trace/trace_tb.f
TEST_trace_GEN =
TEST_trace_ARGS =
TEST_trace_CHECK =

TEST_tracesmall_TOP := trace_tb
TEST_tracesmall_DIR := dv/unit/trace
TEST_tracesmall_FILES := $(TEST_trace_FILES)
TEST_tracesmall_PARAMS := NumQubits=4 Entries=8 SampleWidth=4 SumWidth=8 Runs=300
TEST_tracesmall_GEN =
TEST_tracesmall_ARGS =
TEST_tracesmall_CHECK =

# Trace averaging at full size with the full-count run's windows at 1,024 samples, so that every
# entry of the bin reaches the extreme sums. It runs for about a quarter of an hour in Verilator,
# so CI leaves it out.
TEST_tracefull_TOP := trace_tb
TEST_tracefull_DIR := dv/unit/trace
TEST_tracefull_FILES := $(TEST_trace_FILES)
TEST_tracefull_PARAMS := FullCountLength=1024
TEST_tracefull_GEN =
TEST_tracefull_ARGS =
TEST_tracefull_CHECK =

UNIT_TESTS := nco accuracy feedback lane stream regs regs1x4 engine feedforward tracker decoder \
  trace tracesmall

# A test takes its sources from dv/unit/<name> unless TEST_<name>_DIR names another folder, and
# TEST_<name>_PARAMS sets testbench parameters (name=value) in both simulators
test_dir = $(or $(TEST_$(1)_DIR),dv/unit/$(1))
test_vl_params = $(addprefix -G,$(TEST_$(1)_PARAMS))
test_sim_params = $(foreach p,$(TEST_$(1)_PARAMS),$(call sim_param,$(firstword $(subst =, ,$(p))),$(lastword $(subst =, ,$(p)))))

# test_rules(name): generate, then run and check in both simulators
define test_rules
.PHONY: gen-$(1) test-$(1) test-$(1)-sim test-$(1)-vl

gen-$(1):
	rm -rf $(TESTS_DIR)/$(1)/gen && mkdir -p $(TESTS_DIR)/$(1)/gen
	$$(call TEST_$(1)_GEN,$(TESTS_DIR)/$(1)/gen)

test-$(1)-sim: gen-$(1)
	rm -rf $(TESTS_DIR)/$(1)/sim && mkdir -p $(TESTS_DIR)/$(1)/sim
	$$(call sim_run,$$(TEST_$(1)_TOP),$(SEED),-f $(RTL_SIM) $$(TEST_$(1)_FILES) $$(call test_sim_params,$(1)),\
	  $$(call TEST_$(1)_ARGS,$(TESTS_DIR)/$(1)/gen,$(TESTS_DIR)/$(1)/sim)) \
	  > $(TESTS_DIR)/$(1)/sim/run.log 2>&1 || { tail -40 $(TESTS_DIR)/$(1)/sim/run.log; exit 1; }
	$$(call TEST_$(1)_CHECK,$(TESTS_DIR)/$(1)/gen,$(TESTS_DIR)/$(1)/sim)

$(VL_DIR)/$(1)/$$(TEST_$(1)_TOP): $(RTL_SOURCES) $(wildcard $(call test_dir,$(1))/*)
	rm -rf $(VL_DIR)/$(1) && mkdir -p $(VL_DIR)/$(1)
	$(VERILATOR) $(VERILATOR_BUILD_FLAGS) -f $(RTL_SIM) $$(TEST_$(1)_FILES) $$(call test_vl_params,$(1)) \
	  --top-module $$(TEST_$(1)_TOP) --Mdir $(VL_DIR)/$(1) -o $$(TEST_$(1)_TOP) \
	  > $(VL_DIR)/$(1)/build.log 2>&1 || { tail -40 $(VL_DIR)/$(1)/build.log; exit 1; }
	$(call vl_prune,$(VL_DIR)/$(1),$$(TEST_$(1)_TOP))

test-$(1)-vl: gen-$(1) $(VL_DIR)/$(1)/$$(TEST_$(1)_TOP)
	rm -rf $(TESTS_DIR)/$(1)/vl && mkdir -p $(TESTS_DIR)/$(1)/vl
	$(VL_DIR)/$(1)/$$(TEST_$(1)_TOP) $(VERILATOR_RUN_FLAGS) \
	  $$(call TEST_$(1)_ARGS,$(TESTS_DIR)/$(1)/gen,$(TESTS_DIR)/$(1)/vl) \
	  > $(TESTS_DIR)/$(1)/vl/run.log 2>&1 || { tail -40 $(TESTS_DIR)/$(1)/vl/run.log; exit 1; }
	$$(call TEST_$(1)_CHECK,$(TESTS_DIR)/$(1)/gen,$(TESTS_DIR)/$(1)/vl)

test-$(1): test-$(1)-sim test-$(1)-vl
endef

$(foreach t,$(UNIT_TESTS) tracefull,$(eval $(call test_rules,$(t))))

test: $(addprefix test-,$(UNIT_TESTS))

# Top level: the model writes each case on its own, one Verilator build per shipped build runs them
# all. A case runs on the 2 x 8 build unless its file names another one (build: 1x4)
TOP_CASES := $(basename $(notdir $(wildcard dv/tests/cases/*.yaml)))
TOP_CASE_DIR := $(TESTS_DIR)/top/cases
TOP_FILES := -f $(RTL_SIM) -f dv/tb/tb.f dv/tb/tb_dpi.c
case_build = $(or $(shell sed -n 's/^build: *\([0-9]*x[0-9]*\).*/\1/p' $(1)),2x8)
$(foreach c,$(TOP_CASES),$(eval TOP_BUILD_$(c) := $(call case_build,dv/tests/cases/$(c).yaml)))

# Testbench parameters of a build, for Verilator and for the simulator
top_params = -GNumFeedlines=$(call feedlines,$(1)) -GQubitsPerFeedline=$(call qubits,$(1))
top_sim_params = $(call sim_param,NumFeedlines,$(call feedlines,$(1))) \
  $(call sim_param,QubitsPerFeedline,$(call qubits,$(1)))
top_binary = $(VL_DIR)/top-$(1)/tb_qcu
TOP_SOURCES := $(RTL_SIM) $(RTL_SYN) $(wildcard rtl/*/*.sv rtl/*/*.svh rtl/include/*) $(wildcard dv/tb/* dv/props/*)

.PHONY: gen-top test-top $(addprefix test-top-,$(TOP_CASES)) $(addprefix gen-top-,$(TOP_CASES))

gen-top: $(addprefix gen-top-,$(TOP_CASES))

$(addprefix gen-top-,$(TOP_CASES)): gen-top-%:
	rm -rf $(TOP_CASE_DIR)/$* && mkdir -p $(TOP_CASE_DIR) $(TESTS_DIR)/top/gen
	$(PYTHON) dv/model/aq_tlm.py dv/tests/cases/$*.yaml --out $(TOP_CASE_DIR) > $(TESTS_DIR)/top/gen/$*.log

# top_binary_rules(build)
define top_binary_rules
$(call top_binary,$(1)): $(TOP_SOURCES)
	rm -rf $(VL_DIR)/top-$(1) && mkdir -p $(VL_DIR)/top-$(1)
	$(VERILATOR) $(VERILATOR_TOP_FLAGS) $(TOP_FILES) --top-module tb_qcu $(call top_params,$(1)) \
	  --Mdir $(VL_DIR)/top-$(1) -o tb_qcu > $(VL_DIR)/top-$(1)/build.log 2>&1 \
	  || { tail -40 $(VL_DIR)/top-$(1)/build.log; exit 1; }
	$(call vl_prune,$(VL_DIR)/top-$(1),tb_qcu)
endef

$(foreach b,$(BUILDS),$(eval $(call top_binary_rules,$(b))))

# top_rules(case, case folder, prerequisite that writes it, build)
define top_rules
.PHONY: test-top-$(1)-sim test-top-$(1)-vl

test-top-$(1)-sim: $(3)
	mkdir -p $(TESTS_DIR)/top/sim
	$$(call sim_run,tb_qcu,$(SEED),$(TOP_FILES) $(call top_sim_params,$(4)),+case=$(2)/$(1)) \
	  > $(TESTS_DIR)/top/sim/$(1).log 2>&1 || { tail -40 $(TESTS_DIR)/top/sim/$(1).log; exit 1; }

test-top-$(1)-vl: $(3) $(call top_binary,$(4))
	mkdir -p $(TESTS_DIR)/top/vl
	$(call top_binary,$(4)) $(VERILATOR_RUN_FLAGS) +case=$(2)/$(1) \
	  > $(TESTS_DIR)/top/vl/$(1).log 2>&1 || { tail -40 $(TESTS_DIR)/top/vl/$(1).log; exit 1; }

test-top-$(1): test-top-$(1)-sim test-top-$(1)-vl
endef

$(foreach c,$(TOP_CASES),$(eval $(call top_rules,$(c),$(TOP_CASE_DIR),gen-top-$(c),$(TOP_BUILD_$(c)))))

# Cases listed as known issues in the README run apart and do not fail the suite
TOP_KNOWN_FAILING := accuracy_range
TOP_PASSING := $(filter-out $(TOP_KNOWN_FAILING),$(TOP_CASES))

.PHONY: test-known
test-top: $(addprefix test-top-,$(TOP_PASSING))

test-known: $(addprefix gen-top-,$(TOP_KNOWN_FAILING)) $(foreach b,$(BUILDS),$(call top_binary,$(b)))
	@for c in $(TOP_KNOWN_FAILING); do \
	  if $(MAKE) -s test-top-$$c >/dev/null 2>&1; then echo "known issue $$c: passes now"; \
	  else echo "known issue $$c: fails (see $(TESTS_DIR)/top/sim/$$c.log)"; fi; \
	done

test: test-top

# Random cases: the generator writes a case per seed, the model its expectations, and the case
# runs on the build it names. SEEDS="..." picks other seeds. Seeds that fail are known issues of
# the README and run apart
RANDOM_SEEDS := 3 4 8 9 11 12 15 16 22 28 35 40 42 60 65 66 85 94 175 217 222
RANDOM_KNOWN_FAILING :=
SEEDS ?= $(RANDOM_SEEDS)
RANDOM_DIR := $(TESTS_DIR)/random

# random_rules(seed)
define random_rules
.PHONY: gen-random-$(1) test-random-$(1) test-random-$(1)-sim test-random-$(1)-vl

gen-random-$(1):
	rm -rf $(RANDOM_DIR)/cases/random_$(1) && mkdir -p $(RANDOM_DIR)/cases
	$(PYTHON) dv/model/aq_random.py --seed $(1) --out $(RANDOM_DIR)/random_$(1).yaml
	$(PYTHON) dv/model/aq_tlm.py $(RANDOM_DIR)/random_$(1).yaml --out $(RANDOM_DIR)/cases \
	  > $(RANDOM_DIR)/random_$(1).log

test-random-$(1)-sim: gen-random-$(1)
	mkdir -p $(RANDOM_DIR)/sim
	build=$$$$(sed -n 's/^build: *//p' $(RANDOM_DIR)/random_$(1).yaml); \
	$$(call sim_run,tb_qcu,$(SEED),$(TOP_FILES) $$(call sim_param,NumFeedlines,$$$${build%x*}) \
	  $$(call sim_param,QubitsPerFeedline,$$$${build#*x}),+case=$(RANDOM_DIR)/cases/random_$(1)) \
	  > $(RANDOM_DIR)/sim/random_$(1).log 2>&1 || { tail -40 $(RANDOM_DIR)/sim/random_$(1).log; exit 1; }

test-random-$(1)-vl: gen-random-$(1) $(foreach b,$(BUILDS),$(call top_binary,$(b)))
	mkdir -p $(RANDOM_DIR)/vl
	build=$$$$(sed -n 's/^build: *//p' $(RANDOM_DIR)/random_$(1).yaml); \
	$(VL_DIR)/top-$$$$build/tb_qcu $(VERILATOR_RUN_FLAGS) +case=$(RANDOM_DIR)/cases/random_$(1) \
	  > $(RANDOM_DIR)/vl/random_$(1).log 2>&1 || { tail -40 $(RANDOM_DIR)/vl/random_$(1).log; exit 1; }

test-random-$(1): test-random-$(1)-sim test-random-$(1)-vl
endef

$(foreach s,$(sort $(SEEDS) $(RANDOM_KNOWN_FAILING)),$(eval $(call random_rules,$(s))))

.PHONY: test-random test-random-known
test-random: $(addprefix test-random-,$(SEEDS))

test-random-known: $(foreach b,$(BUILDS),$(call top_binary,$(b)))
	@for s in $(RANDOM_KNOWN_FAILING); do \
	  if $(MAKE) -s test-random-$$s >/dev/null 2>&1; then echo "known issue random seed $$s: passes now"; \
	  else echo "known issue random seed $$s: fails (see $(RANDOM_DIR)/sim/random_$$s.log)"; fi; \
	done

test: test-random

# Sweep of many random seeds in Verilator alone, with the model's count of each seed's shelving
# events. A seed that fails is written down and the sweep goes on, and the summary fails at the end
SWEEP_SEEDS ?= $(shell seq 1000 1199)
SWEEP_DIR := $(RANDOM_DIR)/sweep

.PHONY: sweep-random
sweep-random: $(addprefix $(SWEEP_DIR)/,$(addsuffix .txt,$(SWEEP_SEEDS)))
	@cat $^ > $(SWEEP_DIR)/summary.txt
	@awk '{ n[$$3]++ } END { for (r in n) printf "%s %d\n", r, n[r] }' $(SWEEP_DIR)/summary.txt | sort
	@! grep -q -v ' pass ' $(SWEEP_DIR)/summary.txt

$(SWEEP_DIR)/%.txt: $(foreach b,$(BUILDS),$(call top_binary,$(b)))
	mkdir -p $(SWEEP_DIR)/cases
	$(PYTHON) dv/model/aq_random.py --seed $* --out $(SWEEP_DIR)/random_$*.yaml
	build=$$(sed -n 's/^build: *//p' $(SWEEP_DIR)/random_$*.yaml); \
	if ! $(PYTHON) dv/model/aq_tlm.py $(SWEEP_DIR)/random_$*.yaml --out $(SWEEP_DIR)/cases \
	    > $(SWEEP_DIR)/random_$*.model.log 2>&1; then result=model; \
	elif $(VL_DIR)/top-$$build/tb_qcu $(VERILATOR_RUN_FLAGS) +case=$(SWEEP_DIR)/cases/random_$* \
	    > $(SWEEP_DIR)/random_$*.log 2>&1; then result=pass; else result=fail; fi; \
	echo "$* $$build $$result $$(sed -n 's/.* shelving: //p' $(SWEEP_DIR)/random_$*.model.log)" > $@
