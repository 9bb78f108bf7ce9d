# Feeds, trellis engines and level paths of decide on the constant table against the C model's
# trellis, scalar quantizer and dequantizer.
TRELLIS_FEED_UNIT_DIR   := $(BUILD)/unit/trellis_feed
TRELLIS_FEED_UNIT_SEEDS := 1 2
TRELLIS_FEED_UNIT_RTL   := rtl/bly_pkg.sv rtl/xform/bly_xform_pkg.sv rtl/xform/bly_tools_pkg.sv \
                           rtl/mem/bly_mem_pkg.sv rtl/ec/bly_ec_tables_pkg.sv \
                           rtl/quant/bly_trellis_pkg.sv rtl/decide/bly_decide_table_pkg.sv \
                           $(wildcard rtl/mem/bly_sram*.sv) $(wildcard rtl/mem/model/*.sv) \
                           rtl/xform/bly_xform_delay.sv rtl/quant/bly_quant.sv \
                           rtl/quant/bly_dequant.sv \
                           rtl/quant/bly_trellis_rates.sv rtl/quant/bly_trellis_branch.sv \
                           rtl/quant/bly_trellis_step.sv rtl/quant/bly_trellis_quad_step.sv \
                           rtl/quant/bly_trellis_engine.sv \
                           rtl/quant/bly_trellis_checker.sv rtl/quant/bly_trellis_step_checker.sv \
                           rtl/decide/bly_trellis_feed.sv rtl/decide/bly_trellis_feed_checker.sv \
                           rtl/decide/bly_level_path.sv rtl/decide/bly_level_path_checker.sv
TRELLIS_FEED_UNIT_C     := $(filter-out %_main.c,$(wildcard dv/model/*.c)) \
                           dv/unit/trellis_feed/feed_ref.c
TRELLIS_FEED_UNIT_FLAGS := --binary --timing --assert -j $(JOBS) -Wno-fatal --x-assign unique \
                           --x-initial unique --top-module tb_bly_trellis_feed \
                           -Mdir $(TRELLIS_FEED_UNIT_DIR)/obj -o Vtb_bly_trellis_feed

.PHONY: unit-trellis_feed

unit-trellis_feed:
	@mkdir -p $(TRELLIS_FEED_UNIT_DIR)/c
	$(PYTHON) tools/gen_decide_table.py --check
	@for source in $(TRELLIS_FEED_UNIT_C); do \
	  gcc -O2 -std=gnu11 -Wall -Idv/model -c $$source \
	    -o $(TRELLIS_FEED_UNIT_DIR)/c/$$(basename $$source .c).o || exit 1; \
	done
	ar rcs $(TRELLIS_FEED_UNIT_DIR)/libfeed_ref.a $(TRELLIS_FEED_UNIT_DIR)/c/*.o
	$(VERILATOR) $(TRELLIS_FEED_UNIT_FLAGS) -LDFLAGS -lm $(TRELLIS_FEED_UNIT_RTL) \
	  dv/unit/trellis_feed/tb_bly_trellis_feed.sv $(abspath $(TRELLIS_FEED_UNIT_DIR)/libfeed_ref.a)
	@for seed in $(TRELLIS_FEED_UNIT_SEEDS); do \
	  $(TRELLIS_FEED_UNIT_DIR)/obj/Vtb_bly_trellis_feed +verilator+rand+reset+2 \
	    +verilator+seed+$$seed +seed=$$seed | tee $(TRELLIS_FEED_UNIT_DIR)/trellis_feed_$$seed.log; \
	  grep -q '^PASS' $(TRELLIS_FEED_UNIT_DIR)/trellis_feed_$$seed.log || exit 1; \
	done
