BUILD     ?= build
RESULTS   := $(BUILD)/results
JOBS      ?= $(shell nproc)
ELAB_JOBS ?= 2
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

.PHONY: all lint elab test signoff summary synth pnr images clean tb-build test-run run-regs-header \
        measure-rd-cost measure-slot-fill measure-slot-fill-400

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
# The top-level units are the modules instanced in the top, and make synth uses the same list.
UNIT_MATCH   := s/^ *(bly_[a-z0-9_]+) +(\#[(]|u_[a-z0-9_]+ +[(]).*/\1/p
TOP_UNITS    := $(shell sed -nE '$(UNIT_MATCH)' rtl/$(TOP).sv | sort -u)

# The whole design is read with the simulation models of the macros, so nothing is a black box.
# It is kept hierarchical through proc and opt_clean, which then see one module at a time, and is
# flattened only for check. The same passes on a design flattened while it is read need more
# memory than a CI machine has. Every top-level unit is also checked on its own after opt -fast,
# with the transforms inside the stages as black boxes and the two transforms by themselves.
ELAB_UNITS   := $(TOP_UNITS) bly_fwd_xform bly_inv_xform
ELAB_XFORM   := --blackboxed-module bly_fwd_xform --blackboxed-module bly_inv_xform
ELAB_CHECKS  := $(addprefix elab-,$(ELAB_UNITS) top)
ELAB_LATCHES := select -assert-none t:\$$dlatch t:\$$adlatch t:\$$dlatchsr t:\$$sr
elab_script   = $(if $(filter top,$(1)),\
                read_slang --top $(TOP) --best-effort-hierarchy -f $(DESIGN_LIST); \
                hierarchy -check -top $(TOP); proc; opt_clean; flatten; check -assert; $(ELAB_LATCHES),\
                read_slang --top $(1) $(if $(filter bly_fwd_xform bly_inv_xform,$(1)),,$(ELAB_XFORM)) \
                -f $(DESIGN_LIST); hierarchy -check -top $(1); proc; flatten; opt -fast; check -assert; \
                $(ELAB_LATCHES))

elab:
	@rm -f $(RESULTS)/elab-*
	@test -n "$(TOP_UNITS)" || { echo "no unit instances found in rtl/$(TOP).sv" >&2; false; }
	@$(MAKE) --no-print-directory -k -j $(ELAB_JOBS) $(addprefix run-,$(ELAB_CHECKS)); true
	@$(SUMMARY) $(ELAB_CHECKS)

run-elab-%:
	@$(CHECK) elab-$* 1800 env TMPDIR=/tmp $(YOSYS) -q -p "$(call elab_script,$*)"

# TOP-LEVEL TESTBENCH
TB_DIR     := $(BUILD)/tb
TB_BIN     := $(TB_DIR)/Vbly_tb_top
TB_SV      := dv/tb/bly_tb_pkg.sv dv/tb/bly_tb_time_base.sv dv/tb/bly_tb_apb_host.sv \
              dv/tb/bly_tb_isp.sv dv/tb/bly_tb_serializer.sv dv/tb/bly_tb_recon_monitor.sv \
              dv/tb/bly_tb_stage_probe.sv dv/tb/bly_tb_mip_monitor.sv dv/tb/bly_tb_top.sv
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
	@$(CHECK) top-build 3600 sh -c 'set -e; rm -rf $(TB_DIR)/c; mkdir -p $(TB_DIR)/c; \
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

# MEASUREMENTS
# The C model makes the hardware's decisions with every tool over the synthetic images at 8, 10 and
# 12 bits. The RD cost is compared with the model's exhaustive search over modes, transforms and
# partitions, and the slot fill is taken at 2 bits per pixel.
MEASURE := $(PYTHON) dv/tools/bly_measure.py --model $(MODEL_BUILD)/bly_venc_model \
           --manifest dv/tests/cases/images.txt --jobs 2

measure-rd-cost: $(MODEL_BUILD)/bly_venc_model
	@$(CHECK) measure-rd-cost 1800 --expect "target 4%, met" $(MEASURE) rd-cost \
	  --work $(BUILD)/measure/rd-cost || { grep -h BLY_MEASURE $(RESULTS)/measure-rd-cost.log; false; }

measure-slot-fill: $(MODEL_BUILD)/bly_venc_model
	@$(CHECK) measure-slot-fill 600 --expect "none over, met" $(MEASURE) slot-fill \
	  --work $(BUILD)/measure/slot-fill || { grep -h BLY_MEASURE $(RESULTS)/measure-slot-fill.log; false; }

# The same images coded as 4:0:0, outside the checks of CI.
measure-slot-fill-400: $(MODEL_BUILD)/bly_venc_model
	@$(CHECK) measure-slot-fill-400 600 --expect "none over, met" $(MEASURE) slot-fill --monochrome \
	  --work $(BUILD)/measure/slot-fill-400 || { grep -h BLY_MEASURE $(RESULTS)/measure-slot-fill-400.log; false; }

TEST_CHECKS := top-build $(addprefix top-,$(TOP_TESTS)) $(addprefix unit-,$(UNITS)) regs-header \
               measure-rd-cost measure-slot-fill

test:
	@rm -f $(RESULTS)/top-* $(RESULTS)/unit-*
	@$(MAKE) -k --no-print-directory -j $(JOBS) test-run; true
	@$(SUMMARY) $(TEST_CHECKS)

test-run: $(addprefix run-top-,$(TOP_TESTS)) $(addprefix run-unit-,$(UNITS)) run-regs-header \
          measure-rd-cost measure-slot-fill

# SIGN-OFF CHECKS
# Proofs, coverage and mutants run after the per-landing checks, each as one check with a result.
SIGNOFF_CHECKS := signoff-formal signoff-coverage signoff-mutants

signoff:
	@rm -f $(addprefix $(RESULTS)/,$(addsuffix .result,$(SIGNOFF_CHECKS)))
	@$(CHECK) signoff-formal 1800 $(MAKE) --no-print-directory formal; true
	@$(CHECK) signoff-coverage 3600 $(MAKE) --no-print-directory coverage; true
	@$(CHECK) signoff-mutants 7200 $(MAKE) --no-print-directory mutants; true
	@$(SUMMARY) $(SIGNOFF_CHECKS)

# The closing count of the checks of .ci/run: lint, elaboration, tests and the whole mutant table.
summary:
	@$(SUMMARY) $(if $(SHIPPED),$(LINT_CHECKS) $(ELAB_CHECKS),lint-lists elab-lists) $(TEST_CHECKS) \
	  mutants

# OTHER TARGETS
# IMPLEMENTATION
# Neither runs in CI. make synth takes the full width, make pnr the 1280-pixel build of the flow.
# Every unit instanced in the top is synthesized and timed on its own. A module that repeats inside
# a unit, or that is too large to map inside its stage, is synthesized first and read as a black
# box by every module above it. The levels run in order: the lane trees and transpose stores of the
# transforms, then the transforms and the engines of the stages, then the stage blocks that hold
# them, then the units. The glue of the top comes last, with every unit as a black box, and its
# report links all netlists into one hierarchy. The linked top is then timed whole, which is the
# only run that sees the paths between units. A module of a level must have one parameter set in
# every instance.
# Only the units and the top take the port budgets of syn/constraints.sdc. A module below a unit is
# driven and taken by its parent, so its own run times the paths between its registers and reports
# its port paths without a verdict. Every run links the netlists below its module, and a port path
# of a black box is timed in the first parent where both ends are registers, at the latest in the
# unit. The summary fails when no unit or top links a module below a unit.
SYN_DIR     := $(abspath $(BUILD)/synth)
SYN_JOBS    ?= 2
SYN_LEAVES  := bly_xform_tree bly_xform_transpose
SYN_PARTS   := bly_fwd_xform bly_inv_xform bly_recon_trellis_tu bly_recon_trellis4 bly_recon_pred4 \
               bly_recon_frow4 bly_recon_prep4 bly_decide_trellis
SYN_BLOCKS  := bly_recon_loop4 bly_recon_fallback bly_recon_rates bly_decide_rate \
               bly_decide_residual bly_decide_distortion bly_decide_cost bly_decide_predict \
               bly_cand_buffer bly_decision_buffer bly_search_mip bly_search_mip_cost
SYN_UNITS   := $(TOP_UNITS)
SYN_BELOW   := $(SYN_LEAVES) $(SYN_PARTS) $(SYN_BLOCKS)
SYN_ALL     := $(SYN_BELOW) $(SYN_UNITS)
SYN_CHECKS  := $(addprefix synth-,$(SYN_ALL) $(TOP)) $(addprefix sta-,$(SYN_ALL) $(TOP)) synth-summary
syn_boxes    = $(strip $(if $(filter $(TOP),$(1)),$(SYN_ALL),\
               $(if $(filter $(SYN_LEAVES),$(1)),,\
               $(if $(filter $(SYN_PARTS),$(1)),$(SYN_LEAVES),\
               $(if $(filter $(SYN_BLOCKS),$(1)),$(SYN_LEAVES) $(SYN_PARTS),\
               $(SYN_LEAVES) $(SYN_PARTS) $(SYN_BLOCKS))))))

synth:
	@rm -f $(addprefix $(RESULTS)/,$(addsuffix .result,$(SYN_CHECKS)))
	@test -n "$(TOP_UNITS)" || { echo "no unit instances found in rtl/$(TOP).sv" >&2; false; }
	@$(MAKE) --no-print-directory -k -j $(SYN_JOBS) $(addprefix run-synth-,$(SYN_LEAVES)); true
	@$(MAKE) --no-print-directory -k -j $(SYN_JOBS) $(addprefix run-synth-,$(SYN_PARTS)) \
	  $(addprefix run-sta-,$(SYN_LEAVES)); true
	@$(MAKE) --no-print-directory -k -j $(SYN_JOBS) $(addprefix run-synth-,$(SYN_BLOCKS)) \
	  $(addprefix run-sta-,$(SYN_PARTS)); true
	@$(MAKE) --no-print-directory -k -j $(SYN_JOBS) $(addprefix run-synth-,$(SYN_UNITS)) \
	  $(addprefix run-sta-,$(SYN_BLOCKS)); true
	@$(MAKE) --no-print-directory -k -j $(SYN_JOBS) run-synth-$(TOP) \
	  $(addprefix run-sta-,$(SYN_UNITS)); true
	@$(MAKE) --no-print-directory run-sta-$(TOP); true
	@$(CHECK) synth-summary 60 bash dv/tools/bly_synth_summary.sh $(SYN_DIR) $(RESULTS) $(TOP) \
	  $(SYN_ALL); cat $(SYN_DIR)/summary.txt 2>/dev/null; true
	@$(SUMMARY) $(SYN_CHECKS)

run-synth-%:
	@$(CHECK) synth-$* 7200 env TMPDIR=/tmp BLY_TOP=$* BLY_BOXES="$(call syn_boxes,$*)" \
	  BLY_OUT=$(SYN_DIR) $(YOSYS) -c syn/synth.tcl

# syn/sta.tcl exits with an error when a worst slack is negative or missing at either corner, and
# below a unit only the slacks between registers count.
sta_verdict  = $(if $(filter $(SYN_BELOW),$(1)),port paths left to the parent,timing met at both corners)

run-sta-%:
	@$(CHECK) sta-$* 3600 --expect "$(call sta_verdict,$*)" env BLY_TOP=$* BLY_OUT=$(SYN_DIR) \
	  BLY_BELOW_UNIT=$(if $(filter $(SYN_BELOW),$*),1,0) sta -exit syn/sta.tcl

# The whole design is far past the 40,000 cells that the flow routes on this machine, so make pnr lays
# out the units of the top one after another from the same configuration and constraints.
PNR_UNITS  ?= bly_reset_sync bly_frame_ctx bly_seq bly_rate_ctrl bly_slot_sched bly_reg_file \
              bly_slice_buffer bly_line_store bly_ec_coder
PNR_CHECKS := $(addprefix pnr-,$(PNR_UNITS))

pnr:
	@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME is not set" >&2; false; }
	@rm -f $(addprefix $(RESULTS)/,$(addsuffix .result,$(PNR_CHECKS)))
	@$(foreach unit,$(PNR_UNITS),$(CHECK) pnr-$(unit) 36000 --expect "meets routing and timing" sh -c \
	  'env TMPDIR=/tmp $(MAKE) -C $(FLOW_HOME) DESIGN_CONFIG=$(abspath syn/config.mk) BLY_PNR_TOP=$(unit) \
	  WORK_HOME=$(abspath $(BUILD)/pnr/$(unit)) NUM_CORES=$(JOBS) && $(PYTHON) dv/tools/bly_pnr_check.py \
	  $(abspath $(BUILD)/pnr/$(unit))/logs/asap7/$(unit)/base \
	  $(abspath $(BUILD)/pnr/$(unit))/reports/asap7/$(unit)/base';) true
	@$(SUMMARY) $(PNR_CHECKS)

images:
	$(PYTHON) dv/tools/bly_gen_images.py --manifest dv/tests/cases/images.txt --out dv/tests/cases
	$(PYTHON) dv/tools/bly_fit_mip.py --manifest dv/tests/cases/images.txt --images dv/tests/cases \
	  --out dv/tests/cases/mip_weights.txt

clean:
	rm -rf $(BUILD)
