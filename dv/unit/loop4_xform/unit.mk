# Forward and inverse passes of the 4x4 loop against the C model's transforms of every MTS pair.
LOOP4_XFORM_UNIT_DIR   := $(BUILD)/unit/loop4_xform
LOOP4_XFORM_UNIT_COUNT := 20000
LOOP4_XFORM_UNIT_RTL   := rtl/bly_pkg.sv rtl/xform/bly_xform_pkg.sv rtl/recon/bly_recon_pkg.sv \
                          rtl/recon/bly_recon_frow4.sv rtl/recon/bly_recon_frow4_checker.sv \
                          rtl/recon/bly_recon_xform4.sv
LOOP4_XFORM_UNIT_FLAGS := --binary --timing --assert -j $(JOBS) --top-module tb_bly_recon_xform4 \
                          -Mdir $(LOOP4_XFORM_UNIT_DIR)/obj -o Vtb_bly_recon_xform4 -Wno-fatal \
                          --x-assign unique --x-initial unique

.PHONY: unit-loop4_xform

unit-loop4_xform:
	@mkdir -p $(LOOP4_XFORM_UNIT_DIR)
	gcc -O2 -std=gnu11 -Wall -Idv/model dv/unit/loop4_xform/gen_loop4_xform.c \
	  $(filter-out %_main.c,$(wildcard dv/model/*.c)) -lm -o $(LOOP4_XFORM_UNIT_DIR)/gen_loop4_xform
	$(LOOP4_XFORM_UNIT_DIR)/gen_loop4_xform 1 $(LOOP4_XFORM_UNIT_COUNT) $(LOOP4_XFORM_UNIT_DIR)/xform.txt
	$(VERILATOR) $(LOOP4_XFORM_UNIT_FLAGS) $(LOOP4_XFORM_UNIT_RTL) dv/unit/loop4_xform/tb_bly_recon_xform4.sv
	$(LOOP4_XFORM_UNIT_DIR)/obj/Vtb_bly_recon_xform4 +verilator+rand+reset+2 +verilator+seed+1 \
	  +vectors=$(LOOP4_XFORM_UNIT_DIR)/xform.txt
