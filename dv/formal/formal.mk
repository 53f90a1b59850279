# Formal proofs of the ten key properties, and their deliberate test bugs

FORMAL_DIR = $(BUILD)/fv
FORMAL_TIMEOUT ?= 900
FORMAL_JOBS ?= $(words $(FORMAL_PROPERTIES))
FORMAL_PROPERTIES := group_bound group_release discard stream_sequence feedback_latency signal_path \
  feedforward tracker decoder_sequence trace

.PHONY: formal formal-bugs $(addprefix formal-run-,$(FORMAL_PROPERTIES)) \
  $(addprefix formal-bug-,$(FORMAL_PROPERTIES))

# Every proof must pass, and the table is printed even when one does not. The proofs run in parallel
# even without -j, FORMAL_JOBS at a time. Under make -j they take their slots from make instead,
# because a forced -j in the sub-make would run them on top of the jobs already running.
formal_table = $(PYTHON) dv/formal/fv_run.py table --build $(FORMAL_DIR) $(FORMAL_PROPERTIES)

formal:
	$(MAKE) --no-print-directory $(if $(findstring jobserver,$(MAKEFLAGS)),,-j$(FORMAL_JOBS)) \
	  $(addprefix formal-run-,$(FORMAL_PROPERTIES)) || { $(formal_table); exit 1; }
	$(formal_table)

$(addprefix formal-run-,$(FORMAL_PROPERTIES)): formal-run-%:
	TMPDIR=/tmp $(PYTHON) dv/formal/fv_run.py prove --build $(FORMAL_DIR) --timeout $(FORMAL_TIMEOUT) $*

# Every deliberate test bug must make its proof fail
formal-bugs:
	$(MAKE) --no-print-directory -j$(FORMAL_JOBS) $(addprefix formal-bug-,$(FORMAL_PROPERTIES))
	$(PYTHON) dv/formal/fv_run.py bug-table --build $(FORMAL_DIR) $(FORMAL_PROPERTIES)

$(addprefix formal-bug-,$(FORMAL_PROPERTIES)): formal-bug-%:
	TMPDIR=/tmp $(PYTHON) dv/formal/fv_run.py bug --build $(FORMAL_DIR) --timeout $(FORMAL_TIMEOUT) $*

# Cover statements that show a proof's depth reaches the sequence it is meant to hold. The group
# harness carries the covers of properties 1 and 2. The feedback latency harness runs each cover
# on its own, one after the other, and FORMAL_COVER_TIMEOUT applies to every run.
FORMAL_COVERS := group_bound discard stream_sequence feedback_latency signal_path feedforward \
  tracker decoder_sequence trace
FORMAL_COVER_TIMEOUT ?= 1800

.PHONY: formal-cover $(addprefix formal-cover-,$(FORMAL_COVERS))
formal-cover:
	-$(MAKE) --no-print-directory -j$(FORMAL_JOBS) $(addprefix formal-cover-,$(FORMAL_COVERS))
	$(PYTHON) dv/formal/fv_run.py cover-table --build $(FORMAL_DIR) $(FORMAL_COVERS)

$(addprefix formal-cover-,$(FORMAL_COVERS)): formal-cover-%:
	TMPDIR=/tmp $(PYTHON) dv/formal/fv_run.py cover --build $(FORMAL_DIR) --timeout $(FORMAL_COVER_TIMEOUT) $*
