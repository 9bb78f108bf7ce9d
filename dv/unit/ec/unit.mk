# Entropy coder against the Python reference of the Bitstream specification, on fixed seeds.
EC_UNIT_DIR   := $(BUILD)/unit/ec
EC_UNIT_SEEDS := 1 2 3 4
EC_CODER_SEEDS := 1 2 3 4 5 6 7 8 9 10 11 12 13 14 15 16
EC_UNIT_RTL   := rtl/bly_pkg.sv rtl/mem/bly_mem_pkg.sv rtl/mem/bly_sram_1r1w.sv \
                 rtl/mem/bly_sram_1r1w_macro.sv rtl/mem/bly_plane_ram.sv \
                 $(wildcard rtl/mem/model/*.sv) \
                 rtl/ec/bly_ec_tables_pkg.sv rtl/ec/bly_ec_pkg.sv rtl/ec/bly_ec_bin_pkg.sv \
                 $(filter-out %_pkg.sv %_checker.sv,$(wildcard rtl/ec/*.sv)) \
                 $(wildcard rtl/ec/*_checker.sv)
EC_UNIT_FLAGS := --binary --timing --assert -j $(JOBS) -Wno-fatal \
                 --x-assign unique --x-initial unique

.PHONY: unit-ec

# The generated tables must match their generator before anything is built from them.
unit-ec:
	@mkdir -p $(EC_UNIT_DIR)
	$(PYTHON) tools/gen_tables.py --check
	$(VERILATOR) $(EC_UNIT_FLAGS) --top-module bly_ec_coder_tb -Mdir $(EC_UNIT_DIR)/coder \
	  -o Vbly_ec_coder_tb $(EC_UNIT_RTL) dv/unit/ec/bly_ec_coder_tb.sv
	$(VERILATOR) $(EC_UNIT_FLAGS) --top-module bly_ec_unit_tb -Mdir $(EC_UNIT_DIR)/unit \
	  -o Vbly_ec_unit_tb $(EC_UNIT_RTL) dv/unit/ec/bly_ec_unit_tb.sv
	@for seed in $(EC_CODER_SEEDS); do \
	  $(PYTHON) dv/unit/ec/bly_ec_coder_vectors.py --seed $$seed --slices 16 \
	    --out $(EC_UNIT_DIR)/coder_$$seed.txt || exit 1; \
	  $(EC_UNIT_DIR)/coder/Vbly_ec_coder_tb +verilator+rand+reset+2 +verilator+seed+$$seed \
	    +vectors=$(EC_UNIT_DIR)/coder_$$seed.txt | tee $(EC_UNIT_DIR)/coder_$$seed.log; \
	  grep -q "BLY_TB PASS" $(EC_UNIT_DIR)/coder_$$seed.log || exit 1; \
	done
	@status=0; for seed in $(EC_UNIT_SEEDS); do \
	  $(PYTHON) dv/unit/ec/bly_ec_unit_vectors.py --seed $$seed --slices 8 \
	    --out $(EC_UNIT_DIR)/unit_$$seed.txt || exit 1; \
	  $(EC_UNIT_DIR)/unit/Vbly_ec_unit_tb +verilator+rand+reset+2 +verilator+seed+$$seed \
	    +vectors=$(EC_UNIT_DIR)/unit_$$seed.txt | tee $(EC_UNIT_DIR)/unit_$$seed.log; \
	  grep -q "BLY_TB PASS" $(EC_UNIT_DIR)/unit_$$seed.log || status=1; \
	done; \
	$(PYTHON) dv/unit/ec/bly_ec_unit_vectors.py --seed 1 --slices 3 --worst \
	  --out $(EC_UNIT_DIR)/unit_worst.txt || exit 1; \
	$(EC_UNIT_DIR)/unit/Vbly_ec_unit_tb +verilator+rand+reset+2 \
	  +vectors=$(EC_UNIT_DIR)/unit_worst.txt | tee $(EC_UNIT_DIR)/unit_worst.log; \
	grep -q "BLY_TB PASS" $(EC_UNIT_DIR)/unit_worst.log || status=1; \
	exit $$status
