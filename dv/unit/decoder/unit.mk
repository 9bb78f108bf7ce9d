DECODER_UNIT_DIR    := $(BUILD)/unit/decoder
DECODER_UNIT_LIB    := $(filter-out %_main.c,$(wildcard dv/decoder/*.c))
DECODER_UNIT_HDR    := $(wildcard dv/decoder/*.h)
DECODER_UNIT_CFLAGS := -O2 -std=gnu11 -Wall -Wextra -Werror -Idv/decoder
DECODER_UNIT_ASAN   := -g -fsanitize=address,undefined -fno-sanitize-recover=all
DECODER_UNIT_TEST   := dv/unit/decoder/test_decoder.c
DECODER_UNIT_CLI    := $(DECODER_UNIT_DIR)/bly_decode
DECODER_UNIT_A      := $(DECODER_UNIT_DIR)/libbly_decoder.a

# The cross-check builds its own copy of the encoder model so that it never races the model's
# own unit build for the same objects.
DECODER_UNIT_MODEL  := $(DECODER_UNIT_DIR)/bly_venc_model

.PHONY: unit-decoder decoder-cli

$(DECODER_UNIT_A): $(DECODER_UNIT_LIB) $(DECODER_UNIT_HDR)
	@mkdir -p $(DECODER_UNIT_DIR)/obj
	@rm -f $(DECODER_UNIT_DIR)/obj/*.o $@
	for source in $(DECODER_UNIT_LIB); do \
	  gcc $(DECODER_UNIT_CFLAGS) -c $$source -o $(DECODER_UNIT_DIR)/obj/$$(basename $$source .c).o \
	    || exit 1; \
	done
	ar rcs $@ $(DECODER_UNIT_DIR)/obj/*.o

$(DECODER_UNIT_CLI): dv/decoder/bly_decoder_main.c $(DECODER_UNIT_A)
	gcc $(DECODER_UNIT_CFLAGS) -o $@ dv/decoder/bly_decoder_main.c $(DECODER_UNIT_A)

$(DECODER_UNIT_DIR)/test_decoder: $(DECODER_UNIT_TEST) $(DECODER_UNIT_A)
	gcc $(DECODER_UNIT_CFLAGS) -o $@ $(DECODER_UNIT_TEST) $(DECODER_UNIT_A)

$(DECODER_UNIT_DIR)/test_decoder_asan: $(DECODER_UNIT_TEST) $(DECODER_UNIT_LIB) $(DECODER_UNIT_HDR)
	@mkdir -p $(DECODER_UNIT_DIR)
	gcc $(DECODER_UNIT_CFLAGS) $(DECODER_UNIT_ASAN) -o $@ $(DECODER_UNIT_TEST) $(DECODER_UNIT_LIB)

$(DECODER_UNIT_MODEL): $(wildcard dv/model/*.c dv/model/*.h)
	@mkdir -p $(DECODER_UNIT_DIR)
	gcc -O2 -std=gnu11 -Wall -Idv/model -o $@ $(wildcard dv/model/*.c) -lm

decoder-cli: $(DECODER_UNIT_CLI)

unit-decoder: $(DECODER_UNIT_DIR)/test_decoder $(DECODER_UNIT_DIR)/test_decoder_asan \
              $(DECODER_UNIT_CLI) $(DECODER_UNIT_MODEL)
	$(DECODER_UNIT_DIR)/test_decoder
	bash dv/unit/decoder/cross_check.sh $(DECODER_UNIT_CLI) $(DECODER_UNIT_MODEL) \
	  dv/tests/cases $(DECODER_UNIT_DIR)/cross
	@$(DECODER_UNIT_DIR)/test_decoder_asan $(DECODER_UNIT_DIR)/cross/*.slices \
	  > $(DECODER_UNIT_DIR)/asan.log 2>&1 || { tail -n 20 $(DECODER_UNIT_DIR)/asan.log; exit 1; }
	@echo "sanitizer build: $$(tail -n 2 $(DECODER_UNIT_DIR)/asan.log | tr '\n' ' ')"
