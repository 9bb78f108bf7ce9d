# COVERAGE
COV_DIR            = $(BUILD)/cov
COV_BIN            = $(COV_DIR)/Vbly_tb_top
COV_LIB            = $(abspath $(COV_DIR)/libbly_tb_c.a)
COV_JOBS          ?= 4
VERILATOR_COVERAGE ?= verilator_coverage

# The testbench is built as by tb-build, in its own folder and with line, branch and user points,
# and has the same one-hour limit, because a build on a loaded machine can take that long.
COV_FLAGS = $(subst -Mdir $(TB_DIR),-Mdir $(COV_DIR),$(TB_FLAGS)) --coverage-line --coverage-user

.PHONY: coverage cov-build

cov-build:
	$(if $(findstring -Mdir $(COV_DIR),$(COV_FLAGS)),,$(error coverage.mk: TB_FLAGS no longer names -Mdir $(TB_DIR)))
	@$(CHECK) cov-build 3600 sh -c 'set -e; rm -rf $(COV_DIR)/c $(COV_LIB); mkdir -p $(COV_DIR)/c; \
	  for source in $(TB_C); do \
	    gcc $(TB_CFLAGS) -c $$source -o $(COV_DIR)/c/$$(basename $$source .c).o; \
	  done; \
	  ar rcs $(COV_LIB) $(COV_DIR)/c/*.o; \
	  $(VERILATOR) $(COV_FLAGS) -f $(TB_LIST) $(TB_SV) $(COV_LIB)'

cov-run-%:
	@$(CHECK) cov-$* 1800 --expect "BLY_TB PASS" $(COV_BIN) +verilator+rand+reset+2 \
	  +cases=dv/tests/cases $(call test_args,$*) +verilator+coverage+file+$(COV_DIR)/data/$*.dat

# Only passing tests are merged, because the coverage of a run that failed its checks proves nothing.
coverage:
	@rm -rf $(COV_DIR)/data $(COV_DIR)/merged.dat $(COV_DIR)/annotated $(RESULTS)/cov-*
	@$(MAKE) --no-print-directory cov-build
	@mkdir -p $(COV_DIR)/data
	@$(MAKE) -k --no-print-directory -j $(COV_JOBS) $(addprefix cov-run-,$(TOP_TESTS)); true
	@data=""; logs=""; \
	for test in $(TOP_TESTS); do \
	  if grep -q '^pass' $(RESULTS)/cov-$$test.result 2>/dev/null && [ -s $(COV_DIR)/data/$$test.dat ]; then \
	    data="$$data $(COV_DIR)/data/$$test.dat"; logs="$$logs $(RESULTS)/cov-$$test.log"; \
	  else \
	    echo "not merged: $$test failed or left no coverage data"; \
	  fi; \
	done; \
	if [ -z "$$data" ]; then echo "coverage: no test passed, nothing to merge"; exit 1; fi; \
	$(VERILATOR_COVERAGE) --write $(COV_DIR)/merged.dat $$data || exit 1; \
	$(VERILATOR_COVERAGE) --annotate $(COV_DIR)/annotated --annotate-min 1 $(COV_DIR)/merged.dat || exit 1; \
	$(PYTHON) dv/coverage/bly_coverage.py $(COV_DIR)/merged.dat dv/coverage/exclusions.txt \
	  dv/coverage/cover_points.txt $$logs >$(COV_DIR)/summary.txt; \
	status=$$?; cat $(COV_DIR)/summary.txt; exit $$status
