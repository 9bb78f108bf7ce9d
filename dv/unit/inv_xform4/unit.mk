# 4x4 inverse transform of every MTS pair at every bit depth against the Python transform model.
INV_XFORM4_UNIT_DIR   := $(BUILD)/unit/inv_xform4
INV_XFORM4_UNIT_RTL   := rtl/bly_pkg.sv rtl/xform/bly_xform_pkg.sv rtl/xform/bly_tools_pkg.sv \
                         rtl/ec/bly_ec_pkg.sv rtl/ec/bly_ec_bin_pkg.sv rtl/xform/bly_xform_delay.sv \
                         rtl/xform/bly_inv_xform4.sv
INV_XFORM4_UNIT_FLAGS := --binary --timing --assert -j $(JOBS) --top-module tb_bly_inv_xform4 \
                         -Mdir $(INV_XFORM4_UNIT_DIR)/obj -o Vtb_bly_inv_xform4 -Wno-fatal \
                         --x-assign unique --x-initial unique

.PHONY: unit-inv_xform4

unit-inv_xform4:
	@mkdir -p $(INV_XFORM4_UNIT_DIR)
	PYTHONDONTWRITEBYTECODE=1 $(PYTHON) dv/unit/inv_xform4/gen_vectors.py --seed 1 \
	  $(INV_XFORM4_UNIT_DIR)/inv_xform4.txt
	$(VERILATOR) $(INV_XFORM4_UNIT_FLAGS) $(INV_XFORM4_UNIT_RTL) \
	  dv/unit/inv_xform4/tb_bly_inv_xform4.sv
	$(INV_XFORM4_UNIT_DIR)/obj/Vtb_bly_inv_xform4 +verilator+rand+reset+2 +verilator+seed+1 \
	  +vectors=$(INV_XFORM4_UNIT_DIR)/inv_xform4.txt
