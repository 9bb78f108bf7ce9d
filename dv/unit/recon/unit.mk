# Reconstruct stage against the Python reference, on fixed seeds. The first draws use 16x16 and
# 8x8 CUs only, the second every partition. The last draws take their expected values from the C
# model's entry for given decision records: DC and DCT-II in every partition, then every mode but
# MIP and every MTS pair with 8x8 and 16x16 CUs, which the TU engine serves alone.
RECON_UNIT_DIR   := $(BUILD)/unit/recon
RECON_UNIT_SEEDS := 1 2 3
RECON_UNIT_RTL   := rtl/bly_pkg.sv rtl/mem/bly_mem_pkg.sv rtl/xform/bly_xform_pkg.sv \
                    rtl/recon/bly_recon_pkg.sv rtl/ec/bly_ec_tables_pkg.sv rtl/ec/bly_ec_pkg.sv \
                    rtl/ec/bly_ec_bin_pkg.sv rtl/quant/bly_trellis_pkg.sv \
                    rtl/search/bly_search_pkg.sv rtl/decide/bly_decide_pkg.sv \
                    rtl/mem/bly_sram_1r1w.sv rtl/mem/bly_sram_1r1w_macro.sv rtl/mem/bly_sram_sp.sv \
                    rtl/mem/bly_sram_sp_macro.sv \
                    rtl/mem/bly_plane_ram.sv rtl/mem/bly_ctu_copy.sv $(wildcard rtl/mem/model/*.sv) \
                    $(wildcard rtl/pred/*.sv) \
                    $(filter-out rtl/xform/bly_xform_pkg.sv,$(wildcard rtl/xform/*.sv)) \
                    $(filter-out %_pkg.sv %_checker.sv,$(wildcard rtl/quant/*.sv)) \
                    $(filter-out rtl/recon/bly_recon_pkg.sv,$(wildcard rtl/recon/*.sv))
RECON_UNIT_FLAGS := --binary --timing --assert -j $(JOBS) --top-module bly_recon_tb \
                    -Mdir $(RECON_UNIT_DIR)/obj -o Vbly_recon_tb -Wno-fatal \
                    --x-assign unique --x-initial unique
RECON_UNIT_RUN   := $(RECON_UNIT_DIR)/obj/Vbly_recon_tb +verilator+rand+reset+2

.PHONY: unit-recon recon-unit-build

# The reference's trellis is held to the C model's before any draw with dependent quantization,
# and the C model's entry to the C decoder before the draws that use it.
recon-unit-build: $(RECON_UNIT_DIR)/bly_recon_modes_gen
	@mkdir -p $(RECON_UNIT_DIR)
	gcc -O2 -std=gnu11 -Wall -Idv/model dv/unit/recon/trellis_check.c \
	  $(filter-out %_main.c,$(wildcard dv/model/*.c)) -lm -o $(RECON_UNIT_DIR)/trellis_check
	$(PYTHON) dv/unit/recon/bly_recon_ref.py --check-model $(RECON_UNIT_DIR)/trellis_check --seed 1
	$(RECON_UNIT_DIR)/bly_recon_modes_gen --table dv/tests/cases/mip_weights.txt --check-decoder
	$(VERILATOR) $(RECON_UNIT_FLAGS) $(RECON_UNIT_RTL) dv/tb/bly_tb_recon_monitor.sv \
	  dv/unit/recon/bly_recon_tb.sv

unit-recon: recon-unit-build
	@for seed in $(RECON_UNIT_SEEDS); do \
	  $(PYTHON) dv/unit/recon/bly_recon_ref.py --seed $$seed --no-split4 \
	    --out $(RECON_UNIT_DIR)/large_$$seed.txt || exit 1; \
	  $(RECON_UNIT_RUN) +verilator+seed+$$seed +vectors=$(RECON_UNIT_DIR)/large_$$seed.txt || exit 1; \
	done
	@for seed in $(RECON_UNIT_SEEDS); do \
	  $(PYTHON) dv/unit/recon/bly_recon_ref.py --seed $$seed \
	    --out $(RECON_UNIT_DIR)/all_$$seed.txt || exit 1; \
	  $(RECON_UNIT_RUN) +verilator+seed+$$seed +vectors=$(RECON_UNIT_DIR)/all_$$seed.txt || exit 1; \
	done
	@for seed in $(RECON_UNIT_SEEDS); do \
	  $(PYTHON) dv/unit/recon/bly_recon_ref.py --seed $$seed --dq --split4-only --monochrome \
	    --out $(RECON_UNIT_DIR)/dq4_$$seed.txt || exit 1; \
	  $(RECON_UNIT_RUN) +verilator+seed+$$seed +vectors=$(RECON_UNIT_DIR)/dq4_$$seed.txt || exit 1; \
	done
	@for seed in $(RECON_UNIT_SEEDS); do \
	  $(RECON_UNIT_DIR)/bly_recon_modes_gen --table dv/tests/cases/mip_weights.txt --seed $$seed \
	    --modes dc --out $(RECON_UNIT_DIR)/model_dc_$$seed.txt || exit 1; \
	  $(RECON_UNIT_RUN) +verilator+seed+$$seed +modes \
	    +vectors=$(RECON_UNIT_DIR)/model_dc_$$seed.txt || exit 1; \
	done
	@for seed in $(RECON_UNIT_SEEDS); do \
	  $(RECON_UNIT_DIR)/bly_recon_modes_gen --table dv/tests/cases/mip_weights.txt --seed $$seed \
	    --sizes large --mip off --out $(RECON_UNIT_DIR)/model_large_$$seed.txt || exit 1; \
	  $(RECON_UNIT_RUN) +verilator+seed+$$seed +modes \
	    +vectors=$(RECON_UNIT_DIR)/model_large_$$seed.txt || exit 1; \
	done
