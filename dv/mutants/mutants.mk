# MUTANTS
# Runs every row recorded as killed or equivalent and fails unless each still is.
MUTANT_JOBS ?= 4

.PHONY: mutants

mutants:
	@bash dv/mutants/run.sh --check -j $(MUTANT_JOBS)
