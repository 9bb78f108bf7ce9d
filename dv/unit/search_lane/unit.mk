# Search predictor lane, Hadamard unit and candidate lists against the C model's full search.
SEARCH_LANE_DIR   := $(BUILD)/unit/search_lane
SEARCH_LANE_SEEDS := 1 2 3
SEARCH_LANE_RTL   := rtl/bly_pkg.sv rtl/xform/bly_xform_pkg.sv rtl/mem/bly_mem_pkg.sv \
                     rtl/xform/bly_tools_pkg.sv rtl/search/bly_search_pkg.sv \
                     $(wildcard rtl/mem/bly_sram*.sv) $(wildcard rtl/mem/model/*.sv) \
                     rtl/pred/bly_ref_gather.sv rtl/pred/bly_mip.sv rtl/pred/bly_pred.sv \
                     rtl/pred/bly_pred_checker.sv rtl/search/bly_satd.sv \
                     rtl/search/bly_search_lane.sv rtl/search/bly_search_lane_checker.sv \
                     rtl/search/bly_search_lists.sv rtl/search/bly_search_lists_checker.sv
SEARCH_LANE_C     := $(filter-out %_main.c,$(wildcard dv/model/*.c)) dv/unit/search_lane/lane_ref.c
SEARCH_LANE_FLAGS := --binary --timing --assert -j $(JOBS) -Wno-fatal --x-assign unique \
                     --x-initial unique

.PHONY: unit-search_lane

unit-search_lane:
	@mkdir -p $(SEARCH_LANE_DIR)/c
	@for source in $(SEARCH_LANE_C); do \
	  gcc -O2 -std=gnu11 -Wall -Idv/model -c $$source \
	    -o $(SEARCH_LANE_DIR)/c/$$(basename $$source .c).o || exit 1; \
	done
	ar rcs $(SEARCH_LANE_DIR)/liblane_ref.a $(SEARCH_LANE_DIR)/c/*.o
	$(VERILATOR) $(SEARCH_LANE_FLAGS) --top-module tb_bly_search_lane -Mdir $(SEARCH_LANE_DIR)/obj \
	  -o Vtb_bly_search_lane -LDFLAGS -lm $(SEARCH_LANE_RTL) \
	  dv/unit/search_lane/tb_bly_search_lane.sv $(abspath $(SEARCH_LANE_DIR)/liblane_ref.a)
	@for seed in $(SEARCH_LANE_SEEDS); do \
	  $(SEARCH_LANE_DIR)/obj/Vtb_bly_search_lane +verilator+rand+reset+2 +verilator+seed+$$seed \
	    +seed=$$seed | tee $(SEARCH_LANE_DIR)/lane_$$seed.log; \
	  grep -q '^PASS' $(SEARCH_LANE_DIR)/lane_$$seed.log || exit 1; \
	done
