# Decide's trellis against the C model's trellis, then search and decide against the Python
# reference without and with dependent quantization, on fixed seeds. The MIP runs make the first
# candidate of every block, or of blocks drawn at random, a MIP mode, and the MTS runs set mts_en.
DECIDE_UNIT_DIR   := $(BUILD)/unit/decide
DECIDE_UNIT_SEEDS := 1 2 3 4 5
DECIDE_DQ_SEEDS   := 11 12 13
DECIDE_TOOL_RUNS  := 21:--mts 22:--mip=some 23:--mip=some:--mts 24:--mip=some:--mts:--dq \
                     25:--mip=all:--dq 26:--mip=all:--mts
DECIDE_WORST_RUNS := 102:--mip=all 103:--mip=all:--dq:--mts
DECIDE_UNIT_RTL   := rtl/bly_pkg.sv rtl/mem/bly_mem_pkg.sv rtl/xform/bly_xform_pkg.sv \
                     rtl/ec/bly_ec_tables_pkg.sv rtl/ec/bly_ec_pkg.sv rtl/ec/bly_ec_bin_pkg.sv \
                     rtl/search/bly_search_pkg.sv \
                     rtl/decide/bly_decide_pkg.sv rtl/quant/bly_trellis_pkg.sv \
                     $(filter-out rtl/mem/bly_mem_pkg.sv,$(wildcard rtl/mem/*.sv rtl/mem/model/*.sv)) \
                     $(wildcard rtl/pred/*.sv) \
                     $(filter-out rtl/xform/bly_xform_pkg.sv,$(wildcard rtl/xform/*.sv)) \
                     $(filter-out rtl/quant/bly_trellis_pkg.sv,$(wildcard rtl/quant/*.sv)) \
                     $(filter-out rtl/search/bly_search_pkg.sv,$(wildcard rtl/search/*.sv)) \
                     $(filter-out rtl/decide/bly_decide_pkg.sv,$(wildcard rtl/decide/*.sv))
DECIDE_UNIT_FLAGS := --binary --timing --assert -j $(JOBS) --top-module bly_decide_tb \
                     -Mdir $(DECIDE_UNIT_DIR)/obj -o Vbly_decide_tb -Wno-fatal \
                     --x-assign unique --x-initial unique

DECIDE_TRELLIS_SEEDS := 1 2 3
DECIDE_TRELLIS_C     := $(filter-out %_main.c,$(wildcard dv/model/*.c)) dv/unit/trellis/trellis_ref.c
DECIDE_TRELLIS_FLAGS := --binary --timing --assert -j $(JOBS) --top-module bly_decide_trellis_tb \
                        -Mdir $(DECIDE_UNIT_DIR)/trellis_obj -o Vbly_decide_trellis_tb -Wno-fatal \
                        --x-assign unique --x-initial unique -LDFLAGS -lm
DECIDE_TRELLIS_RTL   := rtl/bly_pkg.sv rtl/mem/bly_mem_pkg.sv rtl/xform/bly_xform_pkg.sv \
                        rtl/ec/bly_ec_tables_pkg.sv rtl/ec/bly_ec_pkg.sv rtl/ec/bly_ec_bin_pkg.sv \
                     rtl/search/bly_search_pkg.sv \
                        rtl/decide/bly_decide_pkg.sv rtl/quant/bly_trellis_pkg.sv \
                        rtl/mem/bly_plane_ram.sv rtl/mem/bly_sram_1r1w.sv rtl/mem/bly_sram_1r1w_macro.sv \
                        $(wildcard rtl/mem/model/*.sv) rtl/quant/bly_trellis_rates.sv \
                        rtl/xform/bly_xform_delay.sv rtl/quant/bly_trellis_branch.sv \
                        rtl/quant/bly_trellis_step.sv \
                        rtl/quant/bly_trellis_quad_step.sv rtl/quant/bly_trellis_engine.sv \
                        rtl/quant/bly_trellis_checker.sv rtl/quant/bly_trellis_step_checker.sv \
                        rtl/decide/bly_decide_trellis.sv rtl/decide/bly_decide_trellis_checker.sv

.PHONY: unit-decide unit-decide-trellis

unit-decide-trellis:
	@mkdir -p $(DECIDE_UNIT_DIR)/c
	@for source in $(DECIDE_TRELLIS_C); do \
	  gcc -O2 -std=gnu11 -Wall -Idv/model -c $$source \
	    -o $(DECIDE_UNIT_DIR)/c/$$(basename $$source .c).o || exit 1; \
	done
	ar rcs $(DECIDE_UNIT_DIR)/libtrellis_ref.a $(DECIDE_UNIT_DIR)/c/*.o
	$(VERILATOR) $(DECIDE_TRELLIS_FLAGS) $(DECIDE_TRELLIS_RTL) dv/unit/decide/bly_decide_trellis_tb.sv \
	  $(abspath $(DECIDE_UNIT_DIR)/libtrellis_ref.a)
	@for seed in $(DECIDE_TRELLIS_SEEDS); do \
	  $(DECIDE_UNIT_DIR)/trellis_obj/Vbly_decide_trellis_tb +verilator+rand+reset+2 \
	    +verilator+seed+$$seed +seed=$$seed | tee $(DECIDE_UNIT_DIR)/trellis_$$seed.log; \
	  grep -q "BLY_TB PASS" $(DECIDE_UNIT_DIR)/trellis_$$seed.log || exit 1; \
	done

unit-decide: unit-decide-trellis
	@mkdir -p $(DECIDE_UNIT_DIR)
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
	@for seed in $(DECIDE_DQ_SEEDS); do \
	  $(PYTHON) dv/unit/decide/bly_decide_ref.py --seed $$seed --ctus 8 --dq \
	    --out $(DECIDE_UNIT_DIR)/vectors_dq_$$seed.txt || exit 1; \
	  $(DECIDE_UNIT_DIR)/obj/Vbly_decide_tb +verilator+rand+reset+2 +verilator+seed+$$seed \
	    +gap=$$seed +vectors=$(DECIDE_UNIT_DIR)/vectors_dq_$$seed.txt | tee $(DECIDE_UNIT_DIR)/run_dq_$$seed.log; \
	  grep -q "BLY_TB PASS" $(DECIDE_UNIT_DIR)/run_dq_$$seed.log || exit 1; \
	done
	$(PYTHON) dv/unit/decide/bly_decide_ref.py --seed 101 --ctus 4 --worst --dq \
	  --out $(DECIDE_UNIT_DIR)/vectors_dq_worst.txt
	$(DECIDE_UNIT_DIR)/obj/Vbly_decide_tb +verilator+rand+reset+2 +verilator+seed+101 \
	  +vectors=$(DECIDE_UNIT_DIR)/vectors_dq_worst.txt | tee $(DECIDE_UNIT_DIR)/run_dq_worst.log
	@grep -q "BLY_TB PASS" $(DECIDE_UNIT_DIR)/run_dq_worst.log
	@for run in $(DECIDE_TOOL_RUNS); do \
	  seed=$${run%%:*}; options=$$(echo $${run#*:} | tr ':' ' '); \
	  $(PYTHON) dv/unit/decide/bly_decide_ref.py --seed $$seed --ctus 6 $$options \
	    --out $(DECIDE_UNIT_DIR)/vectors_tools_$$seed.txt || exit 1; \
	  $(DECIDE_UNIT_DIR)/obj/Vbly_decide_tb +verilator+rand+reset+2 +verilator+seed+$$seed \
	    +gap=$$((seed % 4)) +vectors=$(DECIDE_UNIT_DIR)/vectors_tools_$$seed.txt \
	    | tee $(DECIDE_UNIT_DIR)/run_tools_$$seed.log; \
	  grep -q "BLY_TB PASS" $(DECIDE_UNIT_DIR)/run_tools_$$seed.log || exit 1; \
	done
	@for run in $(DECIDE_WORST_RUNS); do \
	  seed=$${run%%:*}; options=$$(echo $${run#*:} | tr ':' ' '); \
	  $(PYTHON) dv/unit/decide/bly_decide_ref.py --seed $$seed --ctus 4 --worst $$options \
	    --out $(DECIDE_UNIT_DIR)/vectors_tools_worst_$$seed.txt || exit 1; \
	  $(DECIDE_UNIT_DIR)/obj/Vbly_decide_tb +verilator+rand+reset+2 +verilator+seed+$$seed \
	    +vectors=$(DECIDE_UNIT_DIR)/vectors_tools_worst_$$seed.txt \
	    | tee $(DECIDE_UNIT_DIR)/run_tools_worst_$$seed.log; \
	  grep -q "BLY_TB PASS" $(DECIDE_UNIT_DIR)/run_tools_worst_$$seed.log || exit 1; \
	done
