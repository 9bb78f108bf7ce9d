# The Python reference of the decide unit test against the C model, on the same seeds, so that the
# two readings of the Encoder algorithm are held to each other without the RTL.
DECIDE_REF_UNIT_DIR := $(BUILD)/unit/decide_ref
DECIDE_REF_SEEDS    := 1 2 3 4 5 6 7 8
DECIDE_REF_DQ_SEEDS := 11 12 13 14
DECIDE_REF_TOOL_RUNS := 21:--mts 22:--mip=some 23:--mip=some:--mts 24:--mip=some:--mts:--dq \
                        25:--mip=all:--dq 26:--mip=all:--mts

.PHONY: unit-decide_ref

unit-decide_ref:
	@mkdir -p $(DECIDE_REF_UNIT_DIR)
	gcc -O2 -std=gnu11 -Wall -Idv/model dv/unit/decide_ref/decide_cross.c \
	  $(filter-out %_main.c,$(wildcard dv/model/*.c)) -lm -o $(DECIDE_REF_UNIT_DIR)/decide_cross
	@for seed in $(DECIDE_REF_SEEDS); do \
	  $(PYTHON) dv/unit/decide/bly_decide_ref.py --seed $$seed --ctus 8 \
	    --out $(DECIDE_REF_UNIT_DIR)/vectors_$$seed.txt || exit 1; \
	done
	@for seed in $(DECIDE_REF_DQ_SEEDS); do \
	  $(PYTHON) dv/unit/decide/bly_decide_ref.py --seed $$seed --ctus 8 --dq \
	    --out $(DECIDE_REF_UNIT_DIR)/vectors_dq_$$seed.txt || exit 1; \
	done
	$(PYTHON) dv/unit/decide/bly_decide_ref.py --seed 100 --ctus 4 --worst \
	  --out $(DECIDE_REF_UNIT_DIR)/vectors_worst.txt
	$(PYTHON) dv/unit/decide/bly_decide_ref.py --seed 101 --ctus 4 --worst --dq \
	  --out $(DECIDE_REF_UNIT_DIR)/vectors_dq_worst.txt
	@for run in $(DECIDE_REF_TOOL_RUNS); do \
	  seed=$${run%%:*}; options=$$(echo $${run#*:} | tr ':' ' '); \
	  $(PYTHON) dv/unit/decide/bly_decide_ref.py --seed $$seed --ctus 6 $$options \
	    --out $(DECIDE_REF_UNIT_DIR)/vectors_tools_$$seed.txt || exit 1; \
	done
	$(DECIDE_REF_UNIT_DIR)/decide_cross $(DECIDE_REF_UNIT_DIR)/vectors_*.txt \
	  | tee $(DECIDE_REF_UNIT_DIR)/cross.log
	@grep -q "BLY_TB PASS" $(DECIDE_REF_UNIT_DIR)/cross.log
