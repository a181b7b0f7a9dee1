# Random top-level tests on 100 fresh seeds from SOAK_SEED, outside CI

.PHONY: soak

SOAK_SEED ?= 1000
SOAK_COUNT ?= 100

# JOBS (default nproc) sets the parallel runs, as for dv/run_tests.sh
soak:
	SOAK_SEED=$(SOAK_SEED) SOAK_COUNT=$(SOAK_COUNT) bash dv/soak.sh
