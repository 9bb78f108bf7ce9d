# Mode preparation and prediction of the 4x4 loop against the C model's predictor.
LOOP4_PRED_UNIT_DIR   := $(BUILD)/unit/loop4_pred
LOOP4_PRED_UNIT_COUNT := 20000
LOOP4_PRED_UNIT_RTL   := rtl/bly_pkg.sv rtl/xform/bly_xform_pkg.sv rtl/recon/bly_recon_pkg.sv \
                         rtl/recon/bly_recon_prep4.sv rtl/recon/bly_recon_pred4.sv
LOOP4_PRED_UNIT_FLAGS := --binary --timing --assert -j $(JOBS) --top-module tb_bly_recon_pred4 \
                         -Mdir $(LOOP4_PRED_UNIT_DIR)/obj -o Vtb_bly_recon_pred4 -Wno-fatal \
                         --x-assign unique --x-initial unique

.PHONY: unit-loop4_pred

unit-loop4_pred:
	@mkdir -p $(LOOP4_PRED_UNIT_DIR)
	gcc -O2 -std=gnu11 -Wall -Idv/model dv/unit/loop4_pred/gen_loop4_pred.c \
	  $(filter-out %_main.c,$(wildcard dv/model/*.c)) -lm -o $(LOOP4_PRED_UNIT_DIR)/gen_loop4_pred
	$(LOOP4_PRED_UNIT_DIR)/gen_loop4_pred 1 $(LOOP4_PRED_UNIT_COUNT) \
	  $(LOOP4_PRED_UNIT_DIR)/fitted.txt dv/tests/cases/mip_weights.txt
	$(LOOP4_PRED_UNIT_DIR)/gen_loop4_pred 2 $(LOOP4_PRED_UNIT_COUNT) $(LOOP4_PRED_UNIT_DIR)/random.txt
	$(VERILATOR) $(LOOP4_PRED_UNIT_FLAGS) $(LOOP4_PRED_UNIT_RTL) dv/unit/loop4_pred/tb_bly_recon_pred4.sv
	$(LOOP4_PRED_UNIT_DIR)/obj/Vtb_bly_recon_pred4 +verilator+rand+reset+2 +verilator+seed+1 \
	  +vectors=$(LOOP4_PRED_UNIT_DIR)/fitted.txt
	$(LOOP4_PRED_UNIT_DIR)/obj/Vtb_bly_recon_pred4 +verilator+rand+reset+2 +verilator+seed+2 \
	  +vectors=$(LOOP4_PRED_UNIT_DIR)/random.txt
