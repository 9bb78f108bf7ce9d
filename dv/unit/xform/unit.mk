# Forward and inverse transforms against the Python reference, and the kernel bounds.
XFORM_UNIT_DIR   := $(BUILD)/unit/xform
XFORM_UNIT_RTL   := rtl/bly_pkg.sv rtl/xform/bly_xform_pkg.sv rtl/xform/bly_xform_delay.sv \
                    rtl/xform/bly_xform_tree.sv rtl/xform/bly_xform_rows.sv \
                    rtl/mem/bly_mem_pkg.sv rtl/mem/bly_sram_1r1w.sv rtl/xform/bly_xform_transpose.sv \
                    rtl/xform/bly_xform_framer.sv rtl/xform/bly_fwd_xform.sv \
                    rtl/xform/bly_inv_xform.sv rtl/xform/bly_xform_checker.sv
XFORM_UNIT_FLAGS := --binary --timing --assert -j $(JOBS) --top-module tb_bly_xform \
                    -Mdir $(XFORM_UNIT_DIR)/obj -o Vtb_bly_xform -Wno-fatal \
                    --x-assign unique --x-initial unique
XFORM_UNIT_BIN   := $(XFORM_UNIT_DIR)/obj/Vtb_bly_xform +verilator+rand+reset+2 +verilator+seed+1

.PHONY: unit-xform

unit-xform:
	@mkdir -p $(XFORM_UNIT_DIR)
	cd dv/unit/xform && PYTHONDONTWRITEBYTECODE=1 $(PYTHON) check_kernels.py
	PYTHONDONTWRITEBYTECODE=1 $(PYTHON) dv/unit/xform/gen_vectors.py --seed 1 \
	  $(XFORM_UNIT_DIR)/forward.txt
	PYTHONDONTWRITEBYTECODE=1 $(PYTHON) dv/unit/xform/gen_vectors.py --inverse --seed 2 \
	  $(XFORM_UNIT_DIR)/inverse.txt
	PYTHONDONTWRITEBYTECODE=1 $(PYTHON) dv/unit/xform/gen_vectors.py --chain --seed 5 \
	  $(XFORM_UNIT_DIR)/chain.txt
	$(VERILATOR) $(XFORM_UNIT_FLAGS) $(XFORM_UNIT_RTL) dv/unit/xform/tb_bly_xform.sv
	$(XFORM_UNIT_BIN) +vectors=$(XFORM_UNIT_DIR)/forward.txt
	$(XFORM_UNIT_BIN) +vectors=$(XFORM_UNIT_DIR)/forward.txt +gap=30 +seed=3
	$(XFORM_UNIT_BIN) +vectors=$(XFORM_UNIT_DIR)/inverse.txt +inverse
	$(XFORM_UNIT_BIN) +vectors=$(XFORM_UNIT_DIR)/inverse.txt +inverse +gap=30 +seed=4
	$(XFORM_UNIT_BIN) +vectors=$(XFORM_UNIT_DIR)/chain.txt +chain
