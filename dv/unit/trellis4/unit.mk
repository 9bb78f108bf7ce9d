# Trellis of the 4x4 loop against the C model's trellis and dependent dequantizer.
TRELLIS4_UNIT_DIR   := $(BUILD)/unit/trellis4
TRELLIS4_UNIT_COUNT := 20000
TRELLIS4_UNIT_RTL   := rtl/bly_pkg.sv rtl/xform/bly_xform_pkg.sv rtl/recon/bly_recon_pkg.sv \
                       rtl/ec/bly_ec_tables_pkg.sv rtl/quant/bly_trellis_pkg.sv \
                       rtl/recon/bly_recon_trellis4.sv rtl/recon/bly_recon_trellis4_checker.sv
TRELLIS4_UNIT_FLAGS := --binary --timing --assert -j $(JOBS) --top-module tb_bly_recon_trellis4 \
                       -Mdir $(TRELLIS4_UNIT_DIR)/obj -o Vtb_bly_recon_trellis4 -Wno-fatal \
                       --x-assign unique --x-initial unique

.PHONY: unit-trellis4

unit-trellis4:
	@mkdir -p $(TRELLIS4_UNIT_DIR)
	gcc -O2 -std=gnu11 -Wall -Idv/model dv/unit/trellis4/gen_trellis4.c \
	  $(filter-out %_main.c,$(wildcard dv/model/*.c)) -lm -o $(TRELLIS4_UNIT_DIR)/gen_trellis4
	$(TRELLIS4_UNIT_DIR)/gen_trellis4 1 $(TRELLIS4_UNIT_COUNT) $(TRELLIS4_UNIT_DIR)/trellis4.txt
	$(VERILATOR) $(TRELLIS4_UNIT_FLAGS) $(TRELLIS4_UNIT_RTL) dv/unit/trellis4/tb_bly_recon_trellis4.sv
	$(TRELLIS4_UNIT_DIR)/obj/Vtb_bly_recon_trellis4 +verilator+rand+reset+2 +verilator+seed+1 \
	  +vectors=$(TRELLIS4_UNIT_DIR)/trellis4.txt
