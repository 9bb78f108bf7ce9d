# Every row of the table runs, each as one job. A unit row builds with MUTANT_JOBS, and a top-level
# row with the JOBS of make test, so that Verilator groups the C++ files of its copy as it did for
# the original and ccache takes every group that the change leaves alone.
MUTANT_PARALLEL    ?= 3
MUTANT_JOBS        ?= 2
MUTANT_TIMEOUT     ?= 1800
MUTANT_TOP_TIMEOUT ?= 2700

.PHONY: mutants

mutants:
	@rm -f $(BUILD)/mutants/report.txt
	@$(CHECK) mutants 3600 env BUILD=$(abspath $(BUILD)) MUTANT_PARALLEL=$(MUTANT_PARALLEL) \
	  JOBS=$(MUTANT_JOBS) MUTANT_TOP_JOBS=$(JOBS) MUTANT_TIMEOUT=$(MUTANT_TIMEOUT) \
	  MUTANT_TOP_TIMEOUT=$(MUTANT_TOP_TIMEOUT) bash dv/mutants/run.sh; status=$$?; \
	  cat $(BUILD)/mutants/report.txt 2>/dev/null; exit $$status
