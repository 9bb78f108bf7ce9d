# Input unit against the Python reference, on fixed seeds, at both line buffer widths.
INPUT_UNIT_DIR   := $(BUILD)/unit/input
INPUT_UNIT_SEEDS := 1 2 3 4
INPUT_UNIT_RTL   := rtl/bly_pkg.sv rtl/ctrl/bly_ctrl_pkg.sv rtl/mem/bly_mem_pkg.sv $(wildcard rtl/mem/bly_sram*.sv) \
                    $(wildcard rtl/mem/model/*.sv) $(wildcard rtl/input/*.sv) rtl/ctrl/bly_frame_ctx.sv \
                    rtl/ctrl/bly_frame_ctx_checker.sv
INPUT_UNIT_FLAGS := --binary --timing --assert -j $(JOBS) --top-module bly_input_tb \
                    -Mdir $(INPUT_UNIT_DIR)/obj -o Vbly_input_tb -Wno-fatal \
                    --x-assign unique --x-initial unique

.PHONY: unit-input

unit-input:
	@mkdir -p $(INPUT_UNIT_DIR)
	$(VERILATOR) $(INPUT_UNIT_FLAGS) $(INPUT_UNIT_RTL) dv/unit/input/bly_input_tb.sv
	$(VERILATOR) $(INPUT_UNIT_FLAGS) -GMAX_WIDTH=1280 -Mdir $(INPUT_UNIT_DIR)/obj1280 \
	  $(INPUT_UNIT_RTL) dv/unit/input/bly_input_tb.sv
	@for seed in $(INPUT_UNIT_SEEDS); do \
	  $(PYTHON) dv/unit/input/bly_input_ref.py --seed $$seed \
	    --stimulus $(INPUT_UNIT_DIR)/stimulus_$$seed.txt \
	    --expected $(INPUT_UNIT_DIR)/expected_$$seed.txt || exit 1; \
	  $(INPUT_UNIT_DIR)/obj/Vbly_input_tb +verilator+rand+reset+2 +verilator+seed+$$seed \
	    +stimulus=$(INPUT_UNIT_DIR)/stimulus_$$seed.txt \
	    +expected=$(INPUT_UNIT_DIR)/expected_$$seed.txt || exit 1; \
	done
	$(INPUT_UNIT_DIR)/obj1280/Vbly_input_tb +verilator+rand+reset+2 +verilator+seed+1 \
	  +stimulus=$(INPUT_UNIT_DIR)/stimulus_1.txt +expected=$(INPUT_UNIT_DIR)/expected_1.txt
