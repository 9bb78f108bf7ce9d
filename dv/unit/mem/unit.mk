# Plane RAM and CTU buffer copy against reference arrays, on fixed seeds.
MEM_UNIT_DIR   := $(BUILD)/unit/mem
MEM_UNIT_SEEDS := 1 2 3
MEM_UNIT_RTL   := rtl/bly_pkg.sv rtl/mem/bly_mem_pkg.sv $(wildcard rtl/mem/bly_sram*.sv) \
                  $(wildcard rtl/mem/model/*.sv) rtl/mem/bly_plane_ram.sv rtl/mem/bly_ctu_copy.sv \
                  rtl/mem/bly_plane_ram_checker.sv
MEM_UNIT_FLAGS := --binary --timing --assert -j $(JOBS) --top-module bly_plane_tb \
                  -Mdir $(MEM_UNIT_DIR)/obj -o Vbly_plane_tb -Wno-fatal --unroll-count 4 \
                  --x-assign unique --x-initial unique

.PHONY: unit-mem

unit-mem:
	@mkdir -p $(MEM_UNIT_DIR)
	$(VERILATOR) $(MEM_UNIT_FLAGS) $(MEM_UNIT_RTL) dv/unit/mem/bly_plane_tb.sv
	@for seed in $(MEM_UNIT_SEEDS); do \
	  $(MEM_UNIT_DIR)/obj/Vbly_plane_tb +verilator+rand+reset+2 +verilator+seed+$$seed \
	    | tee $(MEM_UNIT_DIR)/seed_$$seed.log; \
	  grep -q "BLY_TB PASS" $(MEM_UNIT_DIR)/seed_$$seed.log || exit 1; \
	done
