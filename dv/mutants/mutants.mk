# Units whose own unit test passes. A unit joins once its test does, and every row of that unit
# is then run against the test its row names, the unit test of the same name for most.
MUTANT_UNITS    := ctrl sched input nbr mem pred xform quant recon ec decide search
MUTANT_PARALLEL ?= 3

.PHONY: mutants

mutants:
	@$(CHECK) mutants 7200 env BUILD=$(abspath $(BUILD)) MUTANT_PARALLEL=$(MUTANT_PARALLEL) JOBS=2 \
	  bash dv/mutants/run.sh $(MUTANT_UNITS)
