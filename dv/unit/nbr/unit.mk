# Line store with stage slots out of phase, and the RAM wrappers, each against its own reference.
NBR_UNIT_DIR   := $(BUILD)/unit/nbr
NBR_UNIT_RTL   := rtl/bly_pkg.sv rtl/mem/bly_mem_pkg.sv $(wildcard rtl/mem/bly_sram*.sv) \
                  $(wildcard rtl/mem/model/*.sv) $(wildcard rtl/nbr/*.sv)
NBR_UNIT_FLAGS := --binary --timing --assert -j $(JOBS) --top-module bly_line_store_tb \
                  -Mdir $(NBR_UNIT_DIR)/obj -o Vbly_line_store_tb -Wno-fatal \
                  --x-assign unique --x-initial unique

SRAM_UNIT_FLAGS := --binary --timing --assert -j $(JOBS) --top-module bly_sram_tb \
                   -Mdir $(NBR_UNIT_DIR)/sram -o Vbly_sram_tb -Wno-fatal

.PHONY: unit-nbr

unit-nbr:
	@mkdir -p $(NBR_UNIT_DIR)
	$(VERILATOR) $(NBR_UNIT_FLAGS) $(NBR_UNIT_RTL) dv/unit/nbr/bly_line_store_tb.sv
	$(NBR_UNIT_DIR)/obj/Vbly_line_store_tb +verilator+rand+reset+2 +verilator+seed+1
	$(VERILATOR) $(NBR_UNIT_FLAGS) -GMAX_WIDTH=1280 -Mdir $(NBR_UNIT_DIR)/obj1280 $(NBR_UNIT_RTL) \
	  dv/unit/nbr/bly_line_store_tb.sv
	$(NBR_UNIT_DIR)/obj1280/Vbly_line_store_tb +verilator+rand+reset+2 +verilator+seed+1
	$(VERILATOR) $(SRAM_UNIT_FLAGS) rtl/mem/bly_mem_pkg.sv $(wildcard rtl/mem/bly_sram*.sv) \
	  $(wildcard rtl/mem/model/*.sv) dv/unit/nbr/bly_sram_check_sp.sv \
	  dv/unit/nbr/bly_sram_check_rf.sv dv/unit/nbr/bly_sram_tb.sv
	$(NBR_UNIT_DIR)/sram/Vbly_sram_tb +verilator+rand+reset+2 +verilator+seed+1
