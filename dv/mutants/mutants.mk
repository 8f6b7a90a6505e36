# ============================================================================
# mutants.mk : planted RTL faults against their tests and proofs
# ============================================================================

MUTANTS := $(PYTHON) dv/mutants/mutants.py

# Rows marked equivalent, one proof each
MUTANT_PROOFS := $(shell awk -F'\t' '$$2 == "equivalent" { print $$1 }' dv/mutants/verdicts.tsv)

.PHONY: mutants mutants-run $(addprefix mutants-prove-,$(MUTANT_PROOFS))

# The test runs and each proof are jobs of their own. A proof is one solver
# run, the longest about 20 minutes, so the proofs go beside the test runs
# rather than after them. Every job runs, so that one log holds every row.
mutants: $(VENV_STAMP)
	$(MAKE) -f $(firstword $(MAKEFILE_LIST)) --no-print-directory -k -j$(JOBS) --output-sync=target \
	  mutants-run $(addprefix mutants-prove-,$(MUTANT_PROOFS))

mutants-run:
	$(MUTANTS) run --jobs $(JOBS)

$(addprefix mutants-prove-,$(MUTANT_PROOFS)): mutants-prove-%:
	$(MUTANTS) prove $* --jobs $(JOBS)
