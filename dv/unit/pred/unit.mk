# Intra predictor with MIP at 16 and 64 samples per cycle against the Python reference, the MIP
# table copy against a plain array and the search MIP lane against its own Python reference.
PRED_UNIT_DIR := $(BUILD)/unit/pred
PRED_UNIT_RTL := rtl/bly_pkg.sv rtl/xform/bly_xform_pkg.sv rtl/mem/bly_mem_pkg.sv \
                 $(wildcard rtl/mem/bly_sram*.sv) $(wildcard rtl/mem/model/*.sv) \
                 rtl/pred/bly_ref_gather.sv rtl/pred/bly_mip.sv rtl/pred/bly_pred.sv \
                 rtl/pred/bly_pred_checker.sv rtl/pred/bly_mip_table.sv \
                 rtl/pred/bly_search_mip.sv \
                 rtl/pred/bly_mip_table_checker.sv
mip_tables_flags = --binary --timing --assert -j $(JOBS) --top-module tb_bly_mip_tables \
                   -Mdir $(PRED_UNIT_DIR)/obj_tables -o Vtb_bly_mip_tables -Wno-fatal \
                   --x-assign unique --x-initial unique
search_mip_flags = --binary --timing --assert -j $(JOBS) --top-module tb_bly_search_mip \
                   -Mdir $(PRED_UNIT_DIR)/obj_search_mip -o Vtb_bly_search_mip -Wno-fatal \
                   --x-assign unique --x-initial unique
pred_unit_flags = --binary --timing --assert -j $(JOBS) --top-module tb_bly_pred \
                  -GSAMPLES_PER_CYCLE=$(1) -Mdir $(PRED_UNIT_DIR)/obj$(1) -o Vtb_bly_pred \
                  -Wno-fatal --x-assign unique --x-initial unique

.PHONY: unit-pred

unit-pred:
	@mkdir -p $(PRED_UNIT_DIR)
	PYTHONDONTWRITEBYTECODE=1 $(PYTHON) dv/unit/pred/gen_vectors.py --modes all --count 1500 --seed 1 \
	  --table $(PRED_UNIT_DIR)/mip_table.txt $(PRED_UNIT_DIR)/modes.txt
	PYTHONDONTWRITEBYTECODE=1 $(PYTHON) dv/unit/pred/gen_vectors.py --modes dc --count 400 --seed 2 \
	  $(PRED_UNIT_DIR)/dc.txt
	$(VERILATOR) $(call pred_unit_flags,16) $(PRED_UNIT_RTL) dv/unit/pred/tb_bly_pred.sv
	$(VERILATOR) $(call pred_unit_flags,64) $(PRED_UNIT_RTL) dv/unit/pred/tb_bly_pred.sv
	$(PRED_UNIT_DIR)/obj16/Vtb_bly_pred +verilator+rand+reset+2 +vectors=$(PRED_UNIT_DIR)/modes.txt \
	  +table=$(PRED_UNIT_DIR)/mip_table.txt
	$(PRED_UNIT_DIR)/obj16/Vtb_bly_pred +verilator+rand+reset+2 +vectors=$(PRED_UNIT_DIR)/dc.txt \
	  +gap=40
	$(PRED_UNIT_DIR)/obj64/Vtb_bly_pred +verilator+rand+reset+2 +vectors=$(PRED_UNIT_DIR)/modes.txt \
	  +table=$(PRED_UNIT_DIR)/mip_table.txt +gap=30
	$(VERILATOR) $(mip_tables_flags) $(PRED_UNIT_RTL) dv/unit/pred/tb_bly_mip_tables.sv
	$(PRED_UNIT_DIR)/obj_tables/Vtb_bly_mip_tables +verilator+rand+reset+2 +verilator+seed+1
	PYTHONDONTWRITEBYTECODE=1 $(PYTHON) dv/unit/pred/gen_search_mip.py --passes 6 --seed 3 \
	  $(PRED_UNIT_DIR)/search_mip.txt
	$(VERILATOR) $(search_mip_flags) $(PRED_UNIT_RTL) dv/unit/pred/tb_bly_search_mip.sv
	$(PRED_UNIT_DIR)/obj_search_mip/Vtb_bly_search_mip +verilator+rand+reset+2 \
	  +vectors=$(PRED_UNIT_DIR)/search_mip.txt
