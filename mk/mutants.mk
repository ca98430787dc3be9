# Mutant runs; rows live in dv/mutants/table.rst

MUTANT_JOBS ?= $(shell nproc)

# The copies build their models without coverage, which no mutant run reads
MUTANT_ENV := COVERAGE=0

.PHONY: mutants mutants-ci

# Every row
mutants:
	$(MUTANT_ENV) python3 dv/mutants/run.py --jobs $(MUTANT_JOBS)

# Rows whose catching test is registered, so runs in CI
mutants-ci:
	$(MUTANT_ENV) python3 dv/mutants/run.py --jobs $(MUTANT_JOBS) --tests "$(TESTS)"
