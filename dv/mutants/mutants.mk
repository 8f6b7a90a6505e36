# ============================================================================
# mutants.mk : planted RTL faults against their tests and proofs
# ============================================================================

MUTANTS    := $(PYTHON) dv/mutants/mutants.py
MUTANT_DIR := $(BUILD_DIR)/mutants

# Time limit of one proof, scaled per row as the test modules are. A test run
# takes the time limit of its module.
MUTANT_PROOF_TIMEOUT ?= 900
MUTANT_PROOF_SCALE_M24 := 4

# Rows of the table, the rows marked equivalent, one proof each, and the rows
# run against their tests, all but those marked equivalent or waived
MUTANT_ROWS    := $(shell awk -F'\t' 'NR > 1 { print $$1 }' dv/mutants/mutants.tsv)
MUTANT_PROOFS  := $(shell awk -F'\t' '$$2 == "equivalent" { print $$1 }' dv/mutants/verdicts.tsv)
MUTANT_SKIPPED := $(shell awk -F'\t' '$$2 == "equivalent" || $$2 == "waived" { print $$1 }' dv/mutants/verdicts.tsv)
MUTANT_TESTS   := $(filter-out $(MUTANT_SKIPPED),$(MUTANT_ROWS))

# Every row is a job of its own. The longer proofs and the test runs of the
# modules with a larger time limit start first.
MUTANT_ROW_TESTS := $(shell awk -F'\t' 'NR > 1 { print $$1 ":" $$7 }' dv/mutants/mutants.tsv)
$(foreach row,$(MUTANT_TESTS),$(eval MUTANT_TEST_SCALE_$(row) := \
  $(TIMEOUT_SCALE_$(patsubst $(row):%,%,$(filter $(row):%,$(MUTANT_ROW_TESTS))))))

MUTANT_PROOF_TARGETS := $(addprefix mutants-prove-,$(call long_first,$(MUTANT_PROOFS),MUTANT_PROOF_SCALE_))
MUTANT_TEST_TARGETS  := $(addprefix mutants-test-,$(call long_first,$(MUTANT_TESTS),MUTANT_TEST_SCALE_))

.PHONY: mutants $(addprefix mutants-prove-,$(MUTANT_PROOFS)) $(addprefix mutants-test-,$(MUTANT_TESTS))

# Every job runs, so that the report holds every row. The summary sets status
# in the recipe that runs it.
mutants_clean   = rm -rf $(addprefix $(MUTANT_DIR)/,$(MUTANT_ROWS))
mutants_summary = $(MUTANTS) report --work $(MUTANT_DIR) || status=1

mutants: $(VENV_STAMP)
	$(mutants_clean)
	$(MAKE) -f $(firstword $(MAKEFILE_LIST)) --no-print-directory -k $(jobs_flag) \
	  $(MUTANT_PROOF_TARGETS) $(MUTANT_TEST_TARGETS) || true
	status=0; \
	$(mutants_summary); \
	exit $$status

$(addprefix mutants-test-,$(MUTANT_TESTS)): mutants-test-%: $(VENV_STAMP)
	@echo "mutant $*"
	@start=$$(date +%s); \
	$(MUTANTS) test $* --work $(MUTANT_DIR) --venv $(VENV); \
	$(call job_seconds,$(MUTANT_DIR)/$*/seconds)

$(addprefix mutants-prove-,$(MUTANT_PROOFS)): mutants-prove-%:
	@echo "prove mutant $*"
	@start=$$(date +%s); \
	$(MUTANTS) prove $* --work $(MUTANT_DIR) \
	  --timeout $$(( $(MUTANT_PROOF_TIMEOUT) * $(or $(MUTANT_PROOF_SCALE_$*),1) )); \
	$(call job_seconds,$(MUTANT_DIR)/$*/seconds)
