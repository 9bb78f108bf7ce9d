# Trellis engines of two and four positions per step and their rate tables against the C model's
# trellis on fixed seeds.
TRELLIS_UNIT_DIR   := $(BUILD)/unit/trellis
TRELLIS_UNIT_SEEDS := 1 2 3
TRELLIS_UNIT_RTL   := rtl/bly_pkg.sv rtl/xform/bly_xform_pkg.sv rtl/mem/bly_mem_pkg.sv \
                      rtl/ec/bly_ec_tables_pkg.sv $(wildcard rtl/mem/bly_sram*.sv) \
                      $(wildcard rtl/mem/model/*.sv) rtl/quant/bly_trellis_pkg.sv \
                      rtl/quant/bly_trellis_rates.sv rtl/xform/bly_xform_delay.sv \
                      rtl/quant/bly_trellis_branch.sv \
                      rtl/quant/bly_trellis_step.sv rtl/quant/bly_trellis_quad_step.sv \
                      rtl/quant/bly_trellis_engine.sv rtl/quant/bly_trellis_checker.sv \
                      rtl/quant/bly_trellis_step_checker.sv
TRELLIS_UNIT_C     := $(filter-out %_main.c,$(wildcard dv/model/*.c)) dv/unit/trellis/trellis_ref.c
TRELLIS_UNIT_FLAGS := --binary --timing --assert -j $(JOBS) -Wno-fatal --x-assign unique \
                      --x-initial unique

.PHONY: unit-trellis

unit-trellis:
	@mkdir -p $(TRELLIS_UNIT_DIR)/c
	@for source in $(TRELLIS_UNIT_C); do \
	  gcc -O2 -std=gnu11 -Wall -Idv/model -c $$source \
	    -o $(TRELLIS_UNIT_DIR)/c/$$(basename $$source .c).o || exit 1; \
	done
	ar rcs $(TRELLIS_UNIT_DIR)/libtrellis_ref.a $(TRELLIS_UNIT_DIR)/c/*.o
	@for positions in 2 4; do \
	  $(VERILATOR) $(TRELLIS_UNIT_FLAGS) --top-module tb_bly_trellis -GSTEP_POSITIONS=$$positions \
	    -Mdir $(TRELLIS_UNIT_DIR)/obj$$positions -o Vtb_bly_trellis -LDFLAGS -lm $(TRELLIS_UNIT_RTL) \
	    dv/unit/trellis/tb_bly_trellis.sv $(abspath $(TRELLIS_UNIT_DIR)/libtrellis_ref.a) || exit 1; \
	done
	@for positions in 2 4; do \
	  for seed in $(TRELLIS_UNIT_SEEDS); do \
	    $(TRELLIS_UNIT_DIR)/obj$$positions/Vtb_bly_trellis +verilator+rand+reset+2 \
	      +verilator+seed+$$seed +seed=$$seed | tee $(TRELLIS_UNIT_DIR)/trellis$${positions}_$$seed.log; \
	    grep -q '^PASS' $(TRELLIS_UNIT_DIR)/trellis$${positions}_$$seed.log || exit 1; \
	  done; \
	done
