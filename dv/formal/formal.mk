VERILATOR ?= verilator
JOBS      ?= $(shell nproc)
BUILD     ?= build

FORMAL_DIR     := $(abspath $(BUILD))/formal
FORMAL_RUN     := bash dv/formal/bly_formal_run.sh $(FORMAL_DIR)
FORMAL_LIMIT   := 600
FORMAL_SBY     := $(sort $(wildcard dv/formal/*.sby))
FORMAL_SEEDS   := 1 2
FORMAL_CHECKS  := $(words $(FORMAL_SBY) $(FORMAL_SEEDS))

FORMAL_SIM_RTL := rtl/bly_pkg.sv rtl/ctrl/bly_ctrl_pkg.sv rtl/ctrl/bly_reset_sync.sv \
                  rtl/ctrl/bly_cfg_check.sv rtl/ctrl/bly_reg_file.sv \
                  rtl/ctrl/bly_frame_ctx.sv rtl/input/bly_input_sof.sv rtl/sched/bly_seq_slot.sv \
                  rtl/sched/bly_seq.sv \
                  rtl/sched/bly_slot_sched.sv
FORMAL_SIM_SV  := dv/formal/bly_formal_pkg.sv $(wildcard dv/formal/*_sva.sv) dv/formal/bly_formal_tb.sv
FORMAL_SIM_BIN := $(FORMAL_DIR)/sim/Vbly_formal_tb
FORMAL_FLAGS   := --binary --timing --assert -j $(JOBS) --top-module bly_formal_tb \
                  -Mdir $(FORMAL_DIR)/sim -o Vbly_formal_tb -Wno-fatal -Wno-WIDTH \
                  -Wno-TIMESCALEMOD --x-assign unique --x-initial unique

.PHONY: formal

# Every proof and run prints one line, and any failure, time-out or tool error fails the target.
formal:
	@mkdir -p $(FORMAL_DIR)
	@rm -f $(FORMAL_DIR)/verdicts
	@for sby_file in $(FORMAL_SBY); do \
	  $(FORMAL_RUN) $(FORMAL_LIMIT) proof $$sby_file | tee -a $(FORMAL_DIR)/verdicts; \
	done
	@if $(VERILATOR) $(FORMAL_FLAGS) $(FORMAL_SIM_RTL) $(FORMAL_SIM_SV) \
	    > $(FORMAL_DIR)/sim-build.log 2>&1; then \
	  for seed in $(FORMAL_SEEDS); do \
	    $(FORMAL_RUN) $(FORMAL_LIMIT) sim sim-seed-$$seed $(FORMAL_SIM_BIN) \
	      +verilator+seed+$$seed +verilator+rand+reset+2 | tee -a $(FORMAL_DIR)/verdicts; \
	  done; \
	else \
	  for seed in $(FORMAL_SEEDS); do \
	    echo "FAIL  sim-seed-$$seed  Verilator build failed (log $(FORMAL_DIR)/sim-build.log)" \
	      | tee -a $(FORMAL_DIR)/verdicts; \
	  done; \
	fi
	@passed=$$(grep -c '^PASS' $(FORMAL_DIR)/verdicts); \
	failed=$$(grep -c '^FAIL' $(FORMAL_DIR)/verdicts); \
	missing=$$(( $(FORMAL_CHECKS) - passed - failed )); \
	[ $$missing -gt 0 ] && echo "FAIL  $$missing checks printed no verdict"; \
	[ $$missing -gt 0 ] && failed=$$(( failed + missing )); \
	echo "$$passed passed, $$failed failed"; \
	[ $$failed -eq 0 ] && [ $$passed -gt 0 ]
