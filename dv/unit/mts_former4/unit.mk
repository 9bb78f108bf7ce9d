# 4x4 five-pair forward transform at every bit depth against the Python transform model.
MTS_FORMER4_UNIT_DIR   := $(BUILD)/unit/mts_former4
MTS_FORMER4_UNIT_RTL   := rtl/bly_pkg.sv rtl/xform/bly_xform_pkg.sv rtl/xform/bly_tools_pkg.sv \
                          rtl/ec/bly_ec_pkg.sv rtl/ec/bly_ec_bin_pkg.sv rtl/xform/bly_xform_delay.sv \
                          rtl/xform/bly_mts_former4.sv
MTS_FORMER4_UNIT_FLAGS := --binary --timing --assert -j $(JOBS) --top-module tb_bly_mts_former4 \
                          -Mdir $(MTS_FORMER4_UNIT_DIR)/obj -o Vtb_bly_mts_former4 -Wno-fatal \
                          --x-assign unique --x-initial unique

.PHONY: unit-mts_former4

unit-mts_former4:
	@mkdir -p $(MTS_FORMER4_UNIT_DIR)
	PYTHONDONTWRITEBYTECODE=1 $(PYTHON) dv/unit/mts_former4/gen_vectors.py --seed 1 \
	  $(MTS_FORMER4_UNIT_DIR)/mts_former4.txt
	$(VERILATOR) $(MTS_FORMER4_UNIT_FLAGS) $(MTS_FORMER4_UNIT_RTL) \
	  dv/unit/mts_former4/tb_bly_mts_former4.sv
	$(MTS_FORMER4_UNIT_DIR)/obj/Vtb_bly_mts_former4 +verilator+rand+reset+2 +verilator+seed+1 \
	  +vectors=$(MTS_FORMER4_UNIT_DIR)/mts_former4.txt
