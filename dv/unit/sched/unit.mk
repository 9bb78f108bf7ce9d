SCHED_UNIT_DIR       := $(BUILD)/unit/sched
SCHED_UNIT_SCENARIOS := basic late cut boundary frames extremes bases relief reset random
SCHED_UNIT_SEEDS     := 1 2 3
SCHED_UNIT_RTL       := rtl/bly_pkg.sv rtl/mem/bly_mem_pkg.sv $(wildcard rtl/mem/bly_sram*.sv) \
                        $(wildcard rtl/mem/model/*.sv) rtl/ctrl/bly_ctrl_pkg.sv \
                        rtl/ctrl/bly_frame_ctx.sv rtl/ctrl/bly_frame_ctx_checker.sv \
                        $(wildcard rtl/sched/*.sv)
SCHED_UNIT_FLAGS     := --binary --timing --assert -j $(JOBS) --top-module bly_sched_tb \
                        -Mdir $(SCHED_UNIT_DIR)/obj -o Vbly_sched_tb -Wno-fatal -Wno-WIDTH -Wno-TIMESCALEMOD \
                        --x-assign unique --x-initial unique

.PHONY: unit-sched

unit-sched:
	@mkdir -p $(SCHED_UNIT_DIR)
	$(VERILATOR) $(SCHED_UNIT_FLAGS) $(SCHED_UNIT_RTL) dv/unit/sched/bly_sched_tb.sv
	@status=0; \
	for case in $(SCHED_UNIT_SCENARIOS); do \
	  seeds=1; [ $$case = random ] && seeds="$(SCHED_UNIT_SEEDS)"; \
	  for seed in $$seeds; do \
	    name=$$case-$$seed; \
	    $(PYTHON) dv/unit/sched/bly_sched_ref.py --scenario $$case --seed $$seed \
	      --stim $(SCHED_UNIT_DIR)/$$name.stim --expect $(SCHED_UNIT_DIR)/$$name.exp || { status=1; continue; }; \
	    $(SCHED_UNIT_DIR)/obj/Vbly_sched_tb +verilator+rand+reset+2 +verilator+seed+$$seed \
	      +stim=$(SCHED_UNIT_DIR)/$$name.stim +expect=$(SCHED_UNIT_DIR)/$$name.exp \
	      > $(SCHED_UNIT_DIR)/$$name.log 2>&1; \
	    if grep -q "BLY_TB PASS" $(SCHED_UNIT_DIR)/$$name.log; then echo "PASS sched $$name"; \
	    else echo "FAIL sched $$name"; tail -n 12 $(SCHED_UNIT_DIR)/$$name.log; status=1; fi; \
	  done; \
	done; \
	for seed in $(SCHED_UNIT_SEEDS); do \
	  name=readback-$$seed; \
	  $(SCHED_UNIT_DIR)/obj/Vbly_sched_tb +verilator+rand+reset+2 +verilator+seed+$$seed +readback \
	    > $(SCHED_UNIT_DIR)/$$name.log 2>&1; \
	  if grep -q "BLY_TB PASS" $(SCHED_UNIT_DIR)/$$name.log; then echo "PASS sched $$name"; \
	  else echo "FAIL sched $$name"; tail -n 12 $(SCHED_UNIT_DIR)/$$name.log; status=1; fi; \
	done; exit $$status
