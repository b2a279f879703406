# one-line fault mutants, each run on a copy under build/mut
MUT_JOBS ?= $(shell n=$$(nproc); echo $$((n > 3 ? n - 2 : 1)))
MUT_TIMEOUT ?= 1800

.PHONY: mutants
mutants:
	MUT_JOBS=$(MUT_JOBS) MUT_TIMEOUT=$(MUT_TIMEOUT) dv/mutants/run.sh
