# Five-pair forward transform at 4, 8 and 16 points and every bit depth against the Python model.
MTS_FORMER_UNIT_DIR   := $(BUILD)/unit/mts_former
MTS_FORMER_UNIT_RTL   := rtl/bly_pkg.sv rtl/xform/bly_xform_pkg.sv rtl/xform/bly_tools_pkg.sv \
                         rtl/mem/bly_mem_pkg.sv rtl/mem/bly_sram_1r1w.sv rtl/xform/bly_xform_delay.sv \
                         rtl/xform/bly_xform_tree.sv rtl/xform/bly_xform_rows.sv \
                         rtl/xform/bly_xform_framer.sv rtl/xform/bly_xform_transpose.sv \
                         rtl/xform/bly_xform_sines.sv rtl/xform/bly_mts_group_store.sv \
                         rtl/xform/bly_mts_former.sv rtl/xform/bly_xform_checker.sv \
                         rtl/xform/bly_mts_former_checker.sv
MTS_FORMER_UNIT_FLAGS := --binary --timing --assert -j $(JOBS) --top-module tb_bly_mts_former \
                         -Mdir $(MTS_FORMER_UNIT_DIR)/obj -o Vtb_bly_mts_former -Wno-fatal \
                         --x-assign unique --x-initial unique

.PHONY: unit-mts_former

unit-mts_former:
	@mkdir -p $(MTS_FORMER_UNIT_DIR)
	PYTHONDONTWRITEBYTECODE=1 $(PYTHON) dv/unit/mts_former/gen_vectors.py --seed 1 \
	  $(MTS_FORMER_UNIT_DIR)/mts_former.txt
	$(VERILATOR) $(MTS_FORMER_UNIT_FLAGS) $(MTS_FORMER_UNIT_RTL) \
	  dv/unit/mts_former/tb_bly_mts_former.sv
	$(MTS_FORMER_UNIT_DIR)/obj/Vtb_bly_mts_former +verilator+rand+reset+2 +verilator+seed+1 \
	  +vectors=$(MTS_FORMER_UNIT_DIR)/mts_former.txt
