# Decide's coefficient queue on random traffic, then search and decide against the Python
# reference, on fixed seeds.
DECIDE_UNIT_DIR   := $(BUILD)/unit/decide
DECIDE_UNIT_SEEDS := 1 2 3 4 5
DECIDE_UNIT_RTL   := rtl/bly_pkg.sv rtl/mem/bly_mem_pkg.sv rtl/xform/bly_xform_pkg.sv \
                     rtl/ec/bly_ec_tables_pkg.sv rtl/search/bly_search_pkg.sv \
                     rtl/decide/bly_decide_pkg.sv \
                     $(filter-out rtl/mem/bly_mem_pkg.sv,$(wildcard rtl/mem/*.sv rtl/mem/model/*.sv)) \
                     $(wildcard rtl/pred/*.sv) \
                     $(filter-out rtl/xform/bly_xform_pkg.sv,$(wildcard rtl/xform/*.sv)) \
                     $(wildcard rtl/quant/*.sv) \
                     $(filter-out rtl/search/bly_search_pkg.sv,$(wildcard rtl/search/*.sv)) \
                     $(filter-out rtl/decide/bly_decide_pkg.sv,$(wildcard rtl/decide/*.sv))
DECIDE_FIFO_SEEDS := 1 2 3
DECIDE_FIFO_RTL   := rtl/mem/bly_mem_pkg.sv rtl/mem/bly_sram_1r1w.sv rtl/mem/bly_sram_1r1w_macro.sv \
                     $(wildcard rtl/mem/model/*.sv) rtl/decide/bly_decide_fifo.sv
DECIDE_FIFO_FLAGS := --binary --timing --assert -j $(JOBS) --top-module bly_decide_fifo_tb \
                     -Mdir $(DECIDE_UNIT_DIR)/fifo_obj -o Vbly_decide_fifo_tb -Wno-fatal \
                     --x-assign unique --x-initial unique
DECIDE_UNIT_FLAGS := --binary --timing --assert -j $(JOBS) --top-module bly_decide_tb \
                     -Mdir $(DECIDE_UNIT_DIR)/obj -o Vbly_decide_tb -Wno-fatal \
                     --x-assign unique --x-initial unique

.PHONY: unit-decide

unit-decide:
	@mkdir -p $(DECIDE_UNIT_DIR)
	$(VERILATOR) $(DECIDE_FIFO_FLAGS) $(DECIDE_FIFO_RTL) dv/unit/decide/bly_decide_fifo_tb.sv
	@for seed in $(DECIDE_FIFO_SEEDS); do \
	  $(DECIDE_UNIT_DIR)/fifo_obj/Vbly_decide_fifo_tb +verilator+rand+reset+2 +verilator+seed+$$seed \
	    +seed=$$seed | tee $(DECIDE_UNIT_DIR)/fifo_$$seed.log; \
	  grep -q "BLY_TB PASS" $(DECIDE_UNIT_DIR)/fifo_$$seed.log || exit 1; \
	done
	$(VERILATOR) $(DECIDE_UNIT_FLAGS) $(DECIDE_UNIT_RTL) dv/unit/decide/bly_decide_tb.sv
	@for seed in $(DECIDE_UNIT_SEEDS); do \
	  $(PYTHON) dv/unit/decide/bly_decide_ref.py --seed $$seed --ctus 8 \
	    --out $(DECIDE_UNIT_DIR)/vectors_$$seed.txt || exit 1; \
	  $(DECIDE_UNIT_DIR)/obj/Vbly_decide_tb +verilator+rand+reset+2 +verilator+seed+$$seed \
	    +gap=$$seed +vectors=$(DECIDE_UNIT_DIR)/vectors_$$seed.txt | tee $(DECIDE_UNIT_DIR)/run_$$seed.log; \
	  grep -q "BLY_TB PASS" $(DECIDE_UNIT_DIR)/run_$$seed.log || exit 1; \
	done
	$(PYTHON) dv/unit/decide/bly_decide_ref.py --seed 100 --ctus 4 --worst \
	  --out $(DECIDE_UNIT_DIR)/vectors_worst.txt
	$(DECIDE_UNIT_DIR)/obj/Vbly_decide_tb +verilator+rand+reset+2 +verilator+seed+100 \
	  +vectors=$(DECIDE_UNIT_DIR)/vectors_worst.txt | tee $(DECIDE_UNIT_DIR)/run_worst.log
	@grep -q "BLY_TB PASS" $(DECIDE_UNIT_DIR)/run_worst.log
