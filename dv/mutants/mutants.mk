# Mutation runs, included from the top Makefile

# Units whose own tests pass, so their rows of the table run in CI
MUTANT_UNITS ?= bch rs core
MUTANT_JOBS ?= 2
MUTANT_TIMEOUT ?= 3600
MUTANT_PYTHON ?= $(or $(PYTHON),python3)

.PHONY: mutants mutants-all

mutants:
	$(MUTANT_PYTHON) dv/mutants/run_mutants.py --units "$(MUTANT_UNITS)" \
		--jobs $(MUTANT_JOBS) --timeout $(MUTANT_TIMEOUT)

mutants-all:
	$(MUTANT_PYTHON) dv/mutants/run_mutants.py --jobs $(MUTANT_JOBS) --timeout $(MUTANT_TIMEOUT)
