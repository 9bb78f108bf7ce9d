SYNC_STAGE_UNIT_DIR := $(BUILD)/unit/sync_stage
SYNC_STAGE_UNIT_RTL  = $(filter-out %_checker.sv,$(filter %.sv,$(shell cat rtl/bly_venc.f)))

.PHONY: unit-sync_stage

unit-sync_stage:
	@mkdir -p $(SYNC_STAGE_UNIT_DIR)
	@$(PYTHON) dv/unit/sync_stage/bly_sync_stage_check.py --out $(SYNC_STAGE_UNIT_DIR) \
	  $(SYNC_STAGE_UNIT_RTL)
