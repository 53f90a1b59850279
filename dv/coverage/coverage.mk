# Line, branch and functional coverage of every unit test, top-level case and random seed

COV_DIR := $(BUILD)/coverage
COV_DATA := $(COV_DIR)/data
COV_VL := $(COV_DIR)/vl
COV_FLAGS := --coverage-line --coverage-user
COV_RUN_FLAGS = $(VERILATOR_RUN_FLAGS) +verilator+coverage+file+$(COV_DATA)/$(1).dat

.PHONY: coverage coverage-report coverage-runs

coverage: coverage-runs
	$(MAKE) --no-print-directory coverage-report

coverage-report:
	$(PYTHON) dv/coverage/report.py --data $(COV_DATA) --exclusions dv/coverage/exclusions.tsv \
	  --bins dv/coverage/bins.tsv --out $(COV_DIR) \
	  $(addprefix unit_,$(UNIT_TESTS)) $(addprefix top_,$(filter-out $(TOP_KNOWN_FAILING),$(TOP_CASES))) \
	  $(addprefix random_,$(RANDOM_SEEDS)) $(addprefix ?top_,$(TOP_KNOWN_FAILING))

# cov_unit_rules(unit)
define cov_unit_rules
.PHONY: cov-unit-$(1)

$(COV_VL)/$(1)/$$(TEST_$(1)_TOP): $(RTL_SOURCES) $(wildcard $(call test_dir,$(1))/*)
	rm -rf $(COV_VL)/$(1) && mkdir -p $(COV_VL)/$(1)
	$(VERILATOR) $(VERILATOR_BUILD_FLAGS) $(COV_FLAGS) -f $(RTL_SIM) $$(TEST_$(1)_FILES) \
	  $$(call test_vl_params,$(1)) --top-module $$(TEST_$(1)_TOP) --Mdir $(COV_VL)/$(1) -o $$(TEST_$(1)_TOP) \
	  > $(COV_VL)/$(1)/build.log 2>&1 || { tail -40 $(COV_VL)/$(1)/build.log; exit 1; }
	$(call vl_prune,$(COV_VL)/$(1),$$(TEST_$(1)_TOP))

cov-unit-$(1): gen-$(1) $(COV_VL)/$(1)/$$(TEST_$(1)_TOP)
	rm -rf $(COV_DIR)/unit/$(1) $(COV_DATA)/unit_$(1).dat && mkdir -p $(COV_DIR)/unit/$(1) $(COV_DATA)
	$(COV_VL)/$(1)/$$(TEST_$(1)_TOP) $$(call COV_RUN_FLAGS,unit_$(1)) \
	  $$(call TEST_$(1)_ARGS,$(TESTS_DIR)/$(1)/gen,$(COV_DIR)/unit/$(1)) \
	  > $(COV_DIR)/unit/$(1)/run.log 2>&1 || { tail -40 $(COV_DIR)/unit/$(1)/run.log; exit 1; }
	$$(call TEST_$(1)_CHECK,$(TESTS_DIR)/$(1)/gen,$(COV_DIR)/unit/$(1))
endef

$(foreach t,$(UNIT_TESTS),$(eval $(call cov_unit_rules,$(t))))

# Top-level binaries, one per shipped build
cov_top_binary = $(COV_VL)/top-$(1)/tb_qcu

define cov_top_binary_rules
$(call cov_top_binary,$(1)): $(TOP_SOURCES)
	rm -rf $(COV_VL)/top-$(1) && mkdir -p $(COV_VL)/top-$(1)
	$(VERILATOR) $(VERILATOR_TOP_FLAGS) $(COV_FLAGS) $(TOP_FILES) --top-module tb_qcu \
	  $(call top_params,$(1)) --Mdir $(COV_VL)/top-$(1) -o tb_qcu > $(COV_VL)/top-$(1)/build.log 2>&1 \
	  || { tail -40 $(COV_VL)/top-$(1)/build.log; exit 1; }
	$(call vl_prune,$(COV_VL)/top-$(1),tb_qcu)
endef

$(foreach b,$(BUILDS),$(eval $(call cov_top_binary_rules,$(b))))

# A known failing case still counts what it reached, and does not fail the target. Verilator
# writes no data file on $fatal, so such a case counts only once it passes.
define cov_top_rules
.PHONY: cov-top-$(1)

cov-top-$(1): gen-top-$(1) $(call cov_top_binary,$(2))
	mkdir -p $(COV_DIR)/top $(COV_DATA) && rm -f $(COV_DATA)/top_$(1).dat
	$(call cov_top_binary,$(2)) $(call COV_RUN_FLAGS,top_$(1)) +case=$(TOP_CASE_DIR)/$(1) \
	  > $(COV_DIR)/top/$(1).log 2>&1 || { tail -40 $(COV_DIR)/top/$(1).log; \
	  $(if $(filter $(1),$(TOP_KNOWN_FAILING)),echo "known issue $(1): fails",exit 1); }
endef

$(foreach c,$(TOP_CASES),$(eval $(call cov_top_rules,$(c),$(TOP_BUILD_$(c)))))

define cov_random_rules
.PHONY: cov-random-$(1)

cov-random-$(1): gen-random-$(1) $(foreach b,$(BUILDS),$(call cov_top_binary,$(b)))
	mkdir -p $(COV_DIR)/random $(COV_DATA) && rm -f $(COV_DATA)/random_$(1).dat
	build=$$$$(sed -n 's/^build: *//p' $(RANDOM_DIR)/random_$(1).yaml); \
	$(COV_VL)/top-$$$$build/tb_qcu $(call COV_RUN_FLAGS,random_$(1)) \
	  +case=$(RANDOM_DIR)/cases/random_$(1) > $(COV_DIR)/random/random_$(1).log 2>&1 \
	  || { tail -40 $(COV_DIR)/random/random_$(1).log; exit 1; }
endef

$(foreach s,$(RANDOM_SEEDS),$(eval $(call cov_random_rules,$(s))))

coverage-runs: $(addprefix cov-unit-,$(UNIT_TESTS)) $(addprefix cov-top-,$(TOP_CASES)) \
  $(addprefix cov-random-,$(RANDOM_SEEDS))
