BUILD     ?= build
RESULTS   := $(BUILD)/results
JOBS      ?= $(shell nproc)
VERILATOR ?= verilator
SLANG     ?= slang
YOSYS     ?= yosys
PYTHON    ?= python3

TOP       := bly_venc_top
SHIPPED   := rtl/bly_venc.f rtl/bly_venc_sim.f
TB_LIST   ?= rtl/bly_venc_sim.f
WAIVERS   := dv/common/bly_lint_waivers.vlt
KNOWN     := dv/tests/known_issues.txt

CHECK     := bash dv/tools/bly_check.sh $(RESULTS)
SUMMARY   := bash dv/tools/bly_summary.sh $(RESULTS) $(KNOWN)

.PHONY: all lint elab test signoff summary synth pnr images clean tb-build test-run run-regs-header

all: lint elab test

include dv/formal/formal.mk
include dv/coverage/coverage.mk
include dv/mutants/mutants.mk

# LINT
# rtl/bly_venc.f is the synthesized design and rtl/bly_venc_sim.f adds its bound checkers. Without
# the checkers some signals are read by nothing, so the design list is linted without UNUSED.
DESIGN_LIST := rtl/bly_venc.f
SIM_LIST    := rtl/bly_venc_sim.f
LINT_CHECKS := $(foreach list,$(SHIPPED),lint-verilator-$(basename $(notdir $(list))) lint-slang-$(basename $(notdir $(list))))
lint_flags   = $(if $(filter $(DESIGN_LIST),$(1)),-Wno-UNUSED)

lint:
	@rm -f $(RESULTS)/lint-*
	@if [ -z "$(SHIPPED)" ]; then $(CHECK) lint-lists 10 sh -c 'echo "no build list rtl/*.f"; false'; fi
	@$(foreach list,$(SHIPPED),\
	  $(CHECK) lint-verilator-$(basename $(notdir $(list))) 900 $(VERILATOR) --lint-only -Wall \
	    $(call lint_flags,$(list)) --top-module $(TOP) $(WAIVERS) -f $(list); \
	  $(CHECK) lint-slang-$(basename $(notdir $(list))) 900 $(SLANG) -q --error-limit=50 -Werror \
	    --top $(TOP) -f $(list);) true
	@$(SUMMARY) $(if $(SHIPPED),$(LINT_CHECKS),lint-lists)

# ELABORATION
# Yosys runs out of time and memory on the whole flattened design, so every top-level unit is
# elaborated and flattened on its own, the transforms inside the stages are elaborated once by
# themselves, and the top is read with every unit as a black box to check the wiring between them.
# A combinational path that leaves a unit and comes back is not seen by this check.
ELAB_UNITS   := bly_reset_sync bly_reg_file bly_frame_ctx bly_seq bly_rate_ctrl bly_slot_sched \
                bly_slice_buffer bly_input bly_line_store bly_search_stage bly_decide_stage \
                bly_recon_stage bly_ec_front bly_ec_ctx_store bly_ec_coder bly_fwd_xform \
                bly_inv_xform
ELAB_XFORM   := --blackboxed-module bly_fwd_xform --blackboxed-module bly_inv_xform
ELAB_CHECKS  := $(addprefix elab-,$(ELAB_UNITS) top)
elab_boxes    = $(if $(filter top,$(1)),$(addprefix --blackboxed-module ,$(ELAB_UNITS)),\
                $(if $(filter bly_fwd_xform bly_inv_xform,$(1)),,$(ELAB_XFORM)))
elab_top      = $(if $(filter top,$(1)),$(TOP),$(1))
elab_script   = read_slang --top $(call elab_top,$(1)) $(call elab_boxes,$(1)) -f $(DESIGN_LIST); \
                hierarchy -check -top $(call elab_top,$(1)); proc; flatten; opt -fast; check -assert; \
                select -assert-none t:\$$dlatch t:\$$adlatch t:\$$dlatchsr t:\$$sr

elab:
	@rm -f $(RESULTS)/elab-*
	@$(MAKE) --no-print-directory -k -j $(JOBS) $(addprefix run-,$(ELAB_CHECKS)); true
	@$(SUMMARY) $(ELAB_CHECKS)

run-elab-%:
	@$(CHECK) elab-$* 900 env TMPDIR=/tmp $(YOSYS) -q -p "$(call elab_script,$*)"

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

# REGISTER HEADER
# The header for software is compared field by field with the register map of the specification.
run-regs-header:
	@$(CHECK) regs-header 120 --expect "agree" $(PYTHON) dv/tools/bly_regs_check.py \
	  --spec doc/interface.rst --header sw/bly_venc_regs.h

TEST_CHECKS := top-build $(addprefix top-,$(TOP_TESTS)) $(addprefix unit-,$(UNITS)) regs-header

test:
	@rm -f $(RESULTS)/top-* $(RESULTS)/unit-*
	@$(MAKE) -k --no-print-directory -j $(JOBS) test-run; true
	@$(SUMMARY) $(TEST_CHECKS)

test-run: $(addprefix run-top-,$(TOP_TESTS)) $(addprefix run-unit-,$(UNITS)) run-regs-header

# SIGN-OFF CHECKS
# Proofs, coverage and mutants run after the per-landing checks, each as one check with a result.
SIGNOFF_CHECKS := signoff-formal signoff-coverage signoff-mutants

signoff:
	@rm -f $(addprefix $(RESULTS)/,$(addsuffix .result,$(SIGNOFF_CHECKS)))
	@$(CHECK) signoff-formal 1800 $(MAKE) --no-print-directory formal; true
	@$(CHECK) signoff-coverage 3600 $(MAKE) --no-print-directory coverage; true
	@$(CHECK) signoff-mutants 7200 $(MAKE) --no-print-directory mutants; true
	@$(SUMMARY) $(SIGNOFF_CHECKS)

# The closing count of every check of lint, elab, test and sign-off.
# The checks of .ci/run: lint, elaboration, tests and the mutants of the units whose tests pass.
summary:
	@$(SUMMARY) $(if $(SHIPPED),$(LINT_CHECKS) $(ELAB_CHECKS),lint-lists elab-lists) $(TEST_CHECKS) \
	  mutants

# OTHER TARGETS
# IMPLEMENTATION
# Neither runs in CI. make synth takes the full width, make pnr the 1280-pixel build of the flow.
synth:
	@$(CHECK) synth 7200 env TMPDIR=/tmp BLY_OUT=$(abspath $(BUILD)/synth) $(YOSYS) -c syn/synth.tcl
	@$(CHECK) synth-sta 3600 env BLY_OUT=$(abspath $(BUILD)/synth) sta -exit syn/sta.tcl

pnr:
	@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME is not set" >&2; false; }
	@$(CHECK) pnr 36000 env TMPDIR=/tmp $(MAKE) -C $(FLOW_HOME) DESIGN_CONFIG=$(abspath syn/config.mk) \
	  WORK_HOME=$(abspath $(BUILD)/pnr) NUM_CORES=$(JOBS)

images:
	$(PYTHON) dv/tools/bly_gen_images.py --manifest dv/tests/cases/images.txt --out dv/tests/cases

clean:
	rm -rf $(BUILD)
