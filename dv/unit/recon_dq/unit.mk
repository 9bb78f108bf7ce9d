# Reconstruct stage with dependent quantization and every partition in 4:2:0, against the Python
# reference. The 8x8 and 16x16 TUs need the trellis of the TU engine. The build has its own folder
# so that it never meets the build of unit-recon.
RECON_DQ_UNIT_DIR := $(BUILD)/unit/recon_dq

.PHONY: unit-recon_dq

unit-recon_dq:
	@mkdir -p $(RECON_DQ_UNIT_DIR)
	$(VERILATOR) $(subst $(RECON_UNIT_DIR),$(RECON_DQ_UNIT_DIR),$(RECON_UNIT_FLAGS)) \
	  $(RECON_UNIT_RTL) dv/tb/bly_tb_recon_monitor.sv dv/unit/recon/bly_recon_tb.sv
	@for seed in $(RECON_UNIT_SEEDS); do \
	  $(PYTHON) dv/unit/recon/bly_recon_ref.py --seed $$seed --dq \
	    --out $(RECON_DQ_UNIT_DIR)/dq_$$seed.txt || exit 1; \
	  $(RECON_DQ_UNIT_DIR)/obj/Vbly_recon_tb +verilator+rand+reset+2 +verilator+seed+$$seed \
	    +vectors=$(RECON_DQ_UNIT_DIR)/dq_$$seed.txt || exit 1; \
	done
