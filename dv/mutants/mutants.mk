# MUTANTS
# Runs every row recorded as killed or equivalent and fails unless each still is. Rows run on
# every core, so each bench builds on two.
MUTANT_JOBS ?= $(JOBS)

.PHONY: mutants

mutants:
	@UNIT_BUILD_JOBS=2 bash dv/mutants/run.sh --check -j $(MUTANT_JOBS)
