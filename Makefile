BUILD     ?= build
RESULTS   := $(BUILD)/results
JOBS      ?= $(shell nproc)
VERILATOR ?= verilator
SLANG     ?= slang
YOSYS     ?= yosys
PYTHON    ?= python3

TOP       := bly_venc_top
SHIPPED   := $(wildcard rtl/*.f)
TB_LIST   ?= rtl/bly_venc.f
WAIVERS   := dv/common/bly_lint_waivers.vlt
KNOWN     := dv/tests/known_issues.txt

CHECK     := bash dv/tools/bly_check.sh $(RESULTS)
SUMMARY   := bash dv/tools/bly_summary.sh $(RESULTS) $(KNOWN)

.PHONY: all lint elab test summary model images clean tb-build test-run

all: lint elab test

# LINT
LINT_CHECKS := $(foreach list,$(SHIPPED),lint-verilator-$(basename $(notdir $(list))) lint-slang-$(basename $(notdir $(list))))

lint:
	@rm -f $(RESULTS)/lint-*
	@if [ -z "$(SHIPPED)" ]; then $(CHECK) lint-lists 10 sh -c 'echo "no build list rtl/*.f"; false'; fi
	@for list in $(SHIPPED); do \
	  name=$$(basename $$list .f); \
	  $(CHECK) lint-verilator-$$name 900 $(VERILATOR) --lint-only -Wall --top-module $(TOP) $(WAIVERS) -f $$list; \
	  $(CHECK) lint-slang-$$name 900 $(SLANG) -q --error-limit=50 -Werror --top $(TOP) -f $$list; \
	done; true
	@$(SUMMARY) $(if $(SHIPPED),$(LINT_CHECKS),lint-lists)

# ELABORATION
# Yosys flattens the design so that a loop or a second driver across module boundaries is seen.
# The bound checkers (bly_*_checker.sv) are left out of the list, because Yosys cannot read
# concurrent assertions and they are never synthesized.
ELAB_CHECKS := $(foreach list,$(SHIPPED),elab-$(basename $(notdir $(list))))
ELAB_SCRIPT  = read_slang --top $(TOP) -f $(BUILD)/elab/$$name.f; hierarchy -check -top $(TOP); \
               proc; flatten; opt_clean; check -assert; \
               select -assert-none t:\$$dlatch t:\$$adlatch t:\$$dlatchsr t:\$$sr

elab:
	@rm -f $(RESULTS)/elab-*
	@if [ -z "$(SHIPPED)" ]; then $(CHECK) elab-lists 10 sh -c 'echo "no build list rtl/*.f"; false'; fi
	@mkdir -p $(BUILD)/elab
	@for list in $(SHIPPED); do \
	  name=$$(basename $$list .f); \
	  grep -v '_checker\.sv$$' $$list > $(BUILD)/elab/$$name.f; \
	  $(CHECK) elab-$$name 1200 env TMPDIR=/tmp $(YOSYS) -p "$(ELAB_SCRIPT)"; \
	done; true
	@$(SUMMARY) $(if $(SHIPPED),$(ELAB_CHECKS),elab-lists)

# TOP-LEVEL TESTBENCH
TB_DIR     := $(BUILD)/tb
TB_BIN     := $(TB_DIR)/Vbly_tb_top
TB_SV      := dv/tb/bly_tb_pkg.sv dv/tb/bly_tb_time_base.sv dv/tb/bly_tb_apb_host.sv \
              dv/tb/bly_tb_isp.sv dv/tb/bly_tb_serializer.sv dv/tb/bly_tb_recon_monitor.sv \
              dv/tb/bly_tb_stage_probe.sv dv/tb/bly_tb_top.sv
MODEL_C    ?= $(filter-out %_main.c,$(wildcard dv/model/*.c))
DECODER_C  ?= $(filter-out %_main.c,$(wildcard dv/decoder/*.c))
MODEL_INC  ?= $(abspath dv/model) $(abspath dv/decoder)
TB_C       := dv/tb/bly_tb_dpi.c $(MODEL_C) $(DECODER_C)
TB_LIB     := $(abspath $(TB_DIR)/libbly_tb_c.a)
TB_CFLAGS  := -O2 -std=gnu11 -Wall $(addprefix -I,$(MODEL_INC)) $(if $(DECODER_C),,-DBLY_TB_NO_DECODER)
TB_FLAGS   := --binary --timing --assert -j $(JOBS) --top-module bly_tb_top -Mdir $(TB_DIR) \
              -o Vbly_tb_top --x-assign unique --x-initial unique -Wno-fatal -Wno-TIMESCALEMOD \
              -Idv/tb -LDFLAGS -lm

TOP_TESTS  := $(shell awk '!/^\#/ && NF { print $$1 }' dv/tests/top_tests.txt)
test_args   = $(shell awk -v n=$(1) '$$1 == n { $$1 = ""; print }' dv/tests/top_tests.txt)

# The C model, decoder and DPI link are built by gcc as C, not by Verilator's C++ compiler.
tb-build:
	@$(CHECK) top-build 1800 sh -c 'set -e; rm -rf $(TB_DIR)/c; mkdir -p $(TB_DIR)/c; \
	  for source in $(TB_C); do \
	    gcc $(TB_CFLAGS) -c $$source -o $(TB_DIR)/c/$$(basename $$source .c).o; \
	  done; \
	  ar rcs $(TB_LIB) $(TB_DIR)/c/*.o; \
	  $(VERILATOR) $(TB_FLAGS) -f $(TB_LIST) $(TB_SV) $(TB_LIB)'

run-top-%: tb-build
	@$(CHECK) top-$* 1800 --expect "BLY_TB PASS" $(TB_BIN) +verilator+rand+reset+2 \
	  +cases=dv/tests/cases $(call test_args,$*)

# UNIT TESTS
UNIT_MK    := $(wildcard dv/unit/*/unit.mk)
UNITS      := $(notdir $(patsubst %/unit.mk,%,$(UNIT_MK)))
include $(UNIT_MK)

run-unit-%:
	@$(CHECK) unit-$* 1800 $(MAKE) --no-print-directory unit-$*

TEST_CHECKS := top-build $(addprefix top-,$(TOP_TESTS)) $(addprefix unit-,$(UNITS))

test:
	@rm -f $(RESULTS)/top-* $(RESULTS)/unit-*
	@$(MAKE) -k --no-print-directory -j $(JOBS) test-run; true
	@$(SUMMARY) $(TEST_CHECKS)

test-run: $(addprefix run-top-,$(TOP_TESTS)) $(addprefix run-unit-,$(UNITS))

# The closing count of every check of lint, elab and test.
summary:
	@$(SUMMARY) $(if $(SHIPPED),$(LINT_CHECKS) $(ELAB_CHECKS),lint-lists elab-lists) $(TEST_CHECKS)

# OTHER TARGETS
model:
	@echo "make model: no protocol model is defined for this design" >&2
	@false

images:
	$(PYTHON) dv/tools/bly_gen_images.py --manifest dv/tests/cases/images.txt --out dv/tests/cases

clean:
	rm -rf $(BUILD)
