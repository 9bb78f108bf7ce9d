# Snapshot register and rate tables of reconstruct against the C model's bin costs and lambda.
RECON_RATES_UNIT_DIR   := $(BUILD)/unit/recon_rates
RECON_RATES_UNIT_COUNT := 600
RECON_RATES_UNIT_RTL   := rtl/bly_pkg.sv rtl/xform/bly_xform_pkg.sv rtl/ec/bly_ec_tables_pkg.sv \
                          rtl/quant/bly_trellis_pkg.sv rtl/search/bly_search_pkg.sv \
                          rtl/decide/bly_decide_pkg.sv rtl/quant/bly_trellis_rates.sv \
                          rtl/recon/bly_recon_rates.sv
RECON_RATES_UNIT_FLAGS := --binary --timing --assert -j $(JOBS) --top-module tb_bly_recon_rates \
                          -Mdir $(RECON_RATES_UNIT_DIR)/obj -o Vtb_bly_recon_rates -Wno-fatal \
                          --x-assign unique --x-initial unique

.PHONY: unit-recon_rates

unit-recon_rates:
	@mkdir -p $(RECON_RATES_UNIT_DIR)
	gcc -O2 -std=gnu11 -Wall -Idv/model dv/unit/recon_rates/gen_recon_rates.c \
	  $(filter-out %_main.c,$(wildcard dv/model/*.c)) -lm -o $(RECON_RATES_UNIT_DIR)/gen_recon_rates
	$(RECON_RATES_UNIT_DIR)/gen_recon_rates 1 $(RECON_RATES_UNIT_COUNT) \
	  $(RECON_RATES_UNIT_DIR)/recon_rates.txt
	$(VERILATOR) $(RECON_RATES_UNIT_FLAGS) $(RECON_RATES_UNIT_RTL) \
	  dv/unit/recon_rates/tb_bly_recon_rates.sv
	$(RECON_RATES_UNIT_DIR)/obj/Vtb_bly_recon_rates +verilator+rand+reset+2 +verilator+seed+1 \
	  +vectors=$(RECON_RATES_UNIT_DIR)/recon_rates.txt
