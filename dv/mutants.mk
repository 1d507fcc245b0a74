# Mutation runs of dv/mutants/mutants.tsv, included by the Makefile

MUTANT_JOBS ?= $(JOBS)

.PHONY: mutants mutants-record

mutants:
	@MUTANT_BUILD=$(BUILD)/mutants MUTANT_JOBS=$(MUTANT_JOBS) MUTANT_VLIB_DIR=$(VLIB_DIR) bash dv/mutants/run.sh

# Same run, and the result of each row is written into its status column
mutants-record:
	@MUTANT_BUILD=$(BUILD)/mutants MUTANT_JOBS=$(MUTANT_JOBS) MUTANT_VLIB_DIR=$(VLIB_DIR) bash dv/mutants/run.sh --record
