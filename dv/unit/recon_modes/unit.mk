# Reconstruct stage against the C model's reconstruction of given decision records, with every
# luma and chroma mode, every MTS pair and both quantizers. The testbench is the one of unit-recon,
# built in its own folder so that both targets can run at once.
RECON_MODES_DIR   := $(BUILD)/unit/recon_modes
RECON_MODES_SEEDS := 1 2 3
RECON_MODES_SIZES := split4 large all
RECON_MODES_GEN   := $(RECON_MODES_DIR)/bly_recon_modes_gen
RECON_MODES_TABLE := dv/tests/cases/mip_weights.txt
RECON_MODES_FLAGS  = $(subst $(RECON_UNIT_DIR)/obj,$(RECON_MODES_DIR)/obj,$(RECON_UNIT_FLAGS))
RECON_MODES_RUN   := $(RECON_MODES_DIR)/obj/Vbly_recon_tb +verilator+rand+reset+2 +modes

.PHONY: unit-recon_modes recon-modes-build

# unit-recon builds its own copy of the generator, because the two targets run in separate makes.
RECON_MODES_SOURCES := dv/unit/recon_modes/bly_recon_modes_gen.c \
                       $(filter-out %_main.c,$(wildcard dv/model/*.c)) \
                       $(filter-out %_main.c,$(wildcard dv/decoder/*.c))

$(BUILD)/unit/%/bly_recon_modes_gen: $(RECON_MODES_SOURCES) $(wildcard dv/model/*.h) \
                                     $(wildcard dv/decoder/*.h)
	@mkdir -p $(dir $@)
	gcc -O2 -std=gnu11 -Wall -Wextra -Idv/model -Idv/decoder -o $@ $(RECON_MODES_SOURCES) -lm

# The entry is held to the C decoder before any draw: pictures coded by the model with random
# decision records must decode to the entry's reconstruction of every CTU.
recon-modes-build: $(RECON_MODES_GEN)
	$(RECON_MODES_GEN) --table $(RECON_MODES_TABLE) --check-decoder
	$(VERILATOR) $(RECON_MODES_FLAGS) $(RECON_UNIT_RTL) dv/tb/bly_tb_recon_monitor.sv \
	  dv/unit/recon/bly_recon_tb.sv

# Every draw runs even after a failing one, so the log names each failing seed. The directed draw
# holds edge CTUs with corner modes, 12-bit full-scale blocks at QP' 75 and 8x8 MIP quadrants next
# to 4x4 MIP CUs.
unit-recon_modes: recon-modes-build
	@failed=0; \
	for sizes in $(RECON_MODES_SIZES); do \
	  for seed in $(RECON_MODES_SEEDS); do \
	    vectors=$(RECON_MODES_DIR)/$${sizes}_$$seed.txt; \
	    $(RECON_MODES_GEN) --table $(RECON_MODES_TABLE) --seed $$seed --sizes $$sizes \
	      --out $$vectors || exit 1; \
	    echo "draw $$sizes seed $$seed"; \
	    $(RECON_MODES_RUN) +verilator+seed+$$seed +vectors=$$vectors || failed=$$((failed + 1)); \
	  done; \
	done; \
	vectors=$(RECON_MODES_DIR)/directed.txt; \
	$(RECON_MODES_GEN) --table $(RECON_MODES_TABLE) --seed 1 --directed --out $$vectors || exit 1; \
	echo "draw directed seed 1"; \
	$(RECON_MODES_RUN) +verilator+seed+1 +vectors=$$vectors || failed=$$((failed + 1)); \
	echo "recon_modes: $$failed failing draws"; \
	test $$failed -eq 0
