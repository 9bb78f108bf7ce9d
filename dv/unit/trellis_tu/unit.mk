# Trellis of the TU engine against the C model's trellis, through DPI, on fixed seeds.
TRELLIS_TU_UNIT_DIR   := $(BUILD)/unit/trellis_tu
TRELLIS_TU_UNIT_SEEDS := 1 2
TRELLIS_TU_UNIT_RTL   := rtl/bly_pkg.sv rtl/xform/bly_xform_pkg.sv rtl/mem/bly_mem_pkg.sv \
                         rtl/recon/bly_recon_pkg.sv rtl/ec/bly_ec_tables_pkg.sv \
                         rtl/quant/bly_trellis_pkg.sv $(wildcard rtl/mem/bly_sram*.sv) \
                         $(wildcard rtl/mem/model/*.sv) rtl/mem/bly_plane_ram.sv \
                         rtl/quant/bly_trellis_rates.sv rtl/recon/bly_recon_trellis_group.sv \
                         rtl/recon/bly_recon_trellis_tu.sv rtl/recon/bly_recon_trellis_tu_checker.sv
TRELLIS_TU_UNIT_C     := $(filter-out %_main.c,$(wildcard dv/model/*.c)) \
                         dv/unit/trellis/trellis_ref.c dv/unit/trellis_tu/trellis_tu_ref.c
TRELLIS_TU_UNIT_FLAGS := --binary --timing --assert -j $(JOBS) -Wno-fatal --x-assign unique \
                         --x-initial unique --top-module tb_bly_recon_trellis_tu \
                         -Mdir $(TRELLIS_TU_UNIT_DIR)/obj -o Vtb_bly_recon_trellis_tu -LDFLAGS -lm

.PHONY: unit-trellis_tu

unit-trellis_tu:
	@mkdir -p $(TRELLIS_TU_UNIT_DIR)/c
	@for source in $(TRELLIS_TU_UNIT_C); do \
	  gcc -O2 -std=gnu11 -Wall -Idv/model -c $$source \
	    -o $(TRELLIS_TU_UNIT_DIR)/c/$$(basename $$source .c).o || exit 1; \
	done
	ar rcs $(TRELLIS_TU_UNIT_DIR)/libtrellis_tu_ref.a $(TRELLIS_TU_UNIT_DIR)/c/*.o
	$(VERILATOR) $(TRELLIS_TU_UNIT_FLAGS) $(TRELLIS_TU_UNIT_RTL) \
	  dv/unit/trellis_tu/tb_bly_recon_trellis_tu.sv \
	  $(abspath $(TRELLIS_TU_UNIT_DIR)/libtrellis_tu_ref.a)
	@for seed in $(TRELLIS_TU_UNIT_SEEDS); do \
	  $(TRELLIS_TU_UNIT_DIR)/obj/Vtb_bly_recon_trellis_tu +verilator+rand+reset+2 \
	    +verilator+seed+$$seed +seed=$$seed | tee $(TRELLIS_TU_UNIT_DIR)/trellis_tu_$$seed.log; \
	  grep -q '^PASS' $(TRELLIS_TU_UNIT_DIR)/trellis_tu_$$seed.log || exit 1; \
	done
