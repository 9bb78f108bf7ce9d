# MTS pair choice over every size, bit depth and search lambda against the Python reference.
MTS_SELECT_UNIT_DIR   := $(BUILD)/unit/mts_select
MTS_SELECT_UNIT_RTL   := rtl/bly_pkg.sv rtl/xform/bly_xform_pkg.sv rtl/xform/bly_tools_pkg.sv \
                         rtl/xform/bly_mts_select.sv
MTS_SELECT_UNIT_FLAGS := --binary --timing --assert -j $(JOBS) --top-module tb_bly_mts_select \
                         -Mdir $(MTS_SELECT_UNIT_DIR)/obj -o Vtb_bly_mts_select -Wno-fatal \
                         --x-assign unique --x-initial unique

.PHONY: unit-mts_select

unit-mts_select:
	@mkdir -p $(MTS_SELECT_UNIT_DIR)
	PYTHONDONTWRITEBYTECODE=1 $(PYTHON) dv/unit/mts_select/gen_vectors.py --seed 1 \
	  $(MTS_SELECT_UNIT_DIR)/mts_select.txt
	$(VERILATOR) $(MTS_SELECT_UNIT_FLAGS) $(MTS_SELECT_UNIT_RTL) dv/unit/mts_select/tb_bly_mts_select.sv
	$(MTS_SELECT_UNIT_DIR)/obj/Vtb_bly_mts_select +verilator+rand+reset+2 +verilator+seed+1 \
	  +vectors=$(MTS_SELECT_UNIT_DIR)/mts_select.txt
