# Quantizer and dequantizer over every QP, size and bit depth against the Python reference.
QUANT_UNIT_DIR   := $(BUILD)/unit/quant
QUANT_UNIT_RTL   := rtl/bly_pkg.sv rtl/xform/bly_xform_pkg.sv rtl/xform/bly_xform_delay.sv \
                    rtl/quant/bly_quant.sv rtl/quant/bly_dequant.sv
QUANT_UNIT_FLAGS := --binary --timing --assert -j $(JOBS) --top-module tb_bly_quant \
                    -Mdir $(QUANT_UNIT_DIR)/obj -o Vtb_bly_quant -Wno-fatal \
                    --x-assign unique --x-initial unique

.PHONY: unit-quant

unit-quant:
	@mkdir -p $(QUANT_UNIT_DIR)
	PYTHONDONTWRITEBYTECODE=1 $(PYTHON) dv/unit/quant/gen_vectors.py --seed 1 $(QUANT_UNIT_DIR)/quant.txt
	$(VERILATOR) $(QUANT_UNIT_FLAGS) $(QUANT_UNIT_RTL) dv/unit/quant/tb_bly_quant.sv
	$(QUANT_UNIT_DIR)/obj/Vtb_bly_quant +verilator+rand+reset+2 +verilator+seed+1 \
	  +vectors=$(QUANT_UNIT_DIR)/quant.txt
