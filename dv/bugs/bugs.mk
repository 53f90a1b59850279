# Deliberate simulation test bugs: each row of dv/bugs/table.tsv in a copy of the RTL, against its case

BUGS_DIR = $(BUILD)/bugs
BUGS_TIMEOUT ?= 600
# Older feedforward cases, which the survey runs every row against
BUGS_SURVEY_CASES ?= $(filter ff_%,$(TOP_CASES))

.PHONY: test-bugs bugs-survey

test-bugs:
	$(PYTHON) dv/bugs/run.py --build $(BUGS_DIR) --timeout $(BUGS_TIMEOUT)

bugs-survey:
	$(PYTHON) dv/bugs/run.py --build $(BUGS_DIR) --timeout $(BUGS_TIMEOUT) --cases $(BUGS_SURVEY_CASES)
