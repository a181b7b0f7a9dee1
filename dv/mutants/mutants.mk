# Mutant runs for the units listed in dv/mutants/units.txt

MUTANT_JOBS ?= 3

ci: mutants

mutants:
	MUTANT_JOBS=$(MUTANT_JOBS) bash dv/mutants/run.sh
