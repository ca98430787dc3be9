# Mutant runs; rows live in dv/mutants/table.rst

MUTANT_JOBS ?= $(shell nproc)

.PHONY: mutants mutants-ci

# Every row
mutants:
	python3 dv/mutants/run.py --jobs $(MUTANT_JOBS)

# Rows whose catching test is registered, so runs in CI
mutants-ci:
	python3 dv/mutants/run.py --jobs $(MUTANT_JOBS) --tests "$(TESTS)"
