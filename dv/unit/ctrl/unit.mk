CTRL_UNIT_DIR   := $(BUILD)/unit/ctrl
CTRL_UNIT_RTL   := rtl/bly_pkg.sv rtl/ctrl/bly_ctrl_pkg.sv rtl/ctrl/bly_reset_sync.sv rtl/input/bly_input_sof.sv \
                   rtl/ctrl/bly_cfg_check.sv rtl/ctrl/bly_reg_file.sv rtl/ctrl/bly_frame_ctx.sv \
                   rtl/ctrl/bly_ctrl_checker.sv rtl/ctrl/bly_frame_ctx_checker.sv
CTRL_UNIT_FLAGS := --binary --timing --assert -j $(JOBS) --top-module bly_ctrl_tb \
                   -Mdir $(CTRL_UNIT_DIR)/obj -o Vbly_ctrl_tb -Wno-fatal -Wno-WIDTH -Wno-TIMESCALEMOD \
                   --x-assign unique --x-initial unique

.PHONY: unit-ctrl

unit-ctrl:
	@mkdir -p $(CTRL_UNIT_DIR)
	$(VERILATOR) $(CTRL_UNIT_FLAGS) $(CTRL_UNIT_RTL) dv/unit/ctrl/bly_ctrl_tb.sv
	@$(CTRL_UNIT_DIR)/obj/Vbly_ctrl_tb +verilator+rand+reset+2 +verilator+seed+1 \
	  > $(CTRL_UNIT_DIR)/run.log 2>&1; \
	if grep -q "BLY_TB PASS" $(CTRL_UNIT_DIR)/run.log; then grep "BLY_TB" $(CTRL_UNIT_DIR)/run.log; \
	else tail -n 30 $(CTRL_UNIT_DIR)/run.log; exit 1; fi
