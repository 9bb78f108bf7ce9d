# Search stage against the C model on fixed seeds, and the shapes of its four-map plane RAM.
SEARCH_UNIT_DIR   := $(BUILD)/unit/search
SEARCH_UNIT_SEEDS := 1 2 3 4
SEARCH_UNIT_DIRECTED := 5 6
SEARCH_UNIT_RTL   := rtl/bly_pkg.sv rtl/xform/bly_xform_pkg.sv rtl/mem/bly_mem_pkg.sv \
                     rtl/xform/bly_tools_pkg.sv rtl/search/bly_search_pkg.sv \
                     $(wildcard rtl/mem/bly_sram*.sv) $(wildcard rtl/mem/model/*.sv) \
                     rtl/mem/bly_plane_ram.sv rtl/mem/bly_wide_plane_ram.sv \
                     rtl/pred/bly_ref_gather.sv rtl/pred/bly_mip.sv rtl/pred/bly_mip_table.sv \
                     rtl/pred/bly_mip_table_checker.sv \
                     rtl/pred/bly_pred.sv rtl/pred/bly_pred_checker.sv rtl/search/bly_satd.sv \
                     rtl/search/bly_search_lane.sv rtl/search/bly_search_lane_checker.sv \
                     rtl/search/bly_search_lists.sv rtl/search/bly_search_lists_checker.sv \
                     rtl/pred/bly_search_mip.sv rtl/search/bly_search_mip_cost.sv \
                     rtl/search/bly_search_copy.sv rtl/search/bly_search_stage.sv \
                     rtl/search/bly_search_checker.sv
SEARCH_UNIT_C     := $(filter-out %_main.c,$(wildcard dv/model/*.c)) dv/unit/search/search_ref.c
SEARCH_UNIT_FLAGS := --binary --timing --assert -j $(JOBS) -Wno-fatal --x-assign unique \
                     --x-initial unique

.PHONY: unit-search

unit-search:
	@mkdir -p $(SEARCH_UNIT_DIR)/c
	@for source in $(SEARCH_UNIT_C); do \
	  gcc -O2 -std=gnu11 -Wall -Idv/model -c $$source \
	    -o $(SEARCH_UNIT_DIR)/c/$$(basename $$source .c).o || exit 1; \
	done
	ar rcs $(SEARCH_UNIT_DIR)/libsearch_ref.a $(SEARCH_UNIT_DIR)/c/*.o
	$(VERILATOR) $(SEARCH_UNIT_FLAGS) --top-module tb_bly_wide_plane_ram -Mdir $(SEARCH_UNIT_DIR)/ram \
	  -o Vtb_bly_wide_plane_ram $(SEARCH_UNIT_RTL) dv/unit/search/tb_bly_wide_plane_ram.sv
	$(VERILATOR) $(SEARCH_UNIT_FLAGS) --top-module tb_bly_search -Mdir $(SEARCH_UNIT_DIR)/stage \
	  -o Vtb_bly_search -LDFLAGS -lm $(SEARCH_UNIT_RTL) dv/unit/search/tb_bly_search.sv \
	  $(abspath $(SEARCH_UNIT_DIR)/libsearch_ref.a)
	@for seed in $(SEARCH_UNIT_SEEDS); do \
	  $(SEARCH_UNIT_DIR)/ram/Vtb_bly_wide_plane_ram +verilator+rand+reset+2 +seed=$$seed \
	    | tee $(SEARCH_UNIT_DIR)/ram_$$seed.log; \
	  grep -q '^PASS' $(SEARCH_UNIT_DIR)/ram_$$seed.log || exit 1; \
	  $(SEARCH_UNIT_DIR)/stage/Vtb_bly_search +verilator+rand+reset+2 +verilator+seed+$$seed \
	    +seed=$$seed | tee $(SEARCH_UNIT_DIR)/stage_$$seed.log; \
	  grep -q '^PASS' $(SEARCH_UNIT_DIR)/stage_$$seed.log || exit 1; \
	done
	@for seed in $(SEARCH_UNIT_DIRECTED); do \
	  $(SEARCH_UNIT_DIR)/stage/Vtb_bly_search +verilator+rand+reset+2 +verilator+seed+$$seed \
	    +seed=$$seed +directed=1 | tee $(SEARCH_UNIT_DIR)/directed_$$seed.log; \
	  grep -q '^PASS' $(SEARCH_UNIT_DIR)/directed_$$seed.log || exit 1; \
	done
