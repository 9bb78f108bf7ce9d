MODEL_SAVED_GOAL := $(.DEFAULT_GOAL)

MODEL_DIR := dv/model
MODEL_BUILD ?= $(if $(BUILD),$(BUILD),build)/model
MODEL_CC ?= gcc
MODEL_CFLAGS := -O2 -std=gnu11 -Wall -Wextra -Werror -I$(MODEL_DIR)
MODEL_LIB_SOURCES := $(filter-out $(MODEL_DIR)/bly_model_main.c,$(wildcard $(MODEL_DIR)/*.c))
MODEL_HEADERS := $(wildcard $(MODEL_DIR)/*.h)

.PHONY: unit-model model-cli

$(MODEL_BUILD)/libbly_model.a: $(MODEL_LIB_SOURCES) $(MODEL_HEADERS)
	@mkdir -p $(MODEL_BUILD)/obj
	cd $(MODEL_BUILD)/obj && $(MODEL_CC) $(MODEL_CFLAGS) -I$(CURDIR)/$(MODEL_DIR) -c $(addprefix $(CURDIR)/,$(MODEL_LIB_SOURCES))
	rm -f $@
	ar rcs $@ $(MODEL_BUILD)/obj/*.o

$(MODEL_BUILD)/bly_venc_model: $(MODEL_DIR)/bly_model_main.c $(MODEL_BUILD)/libbly_model.a
	$(MODEL_CC) $(MODEL_CFLAGS) -o $@ $< $(MODEL_BUILD)/libbly_model.a -lm

MODEL_TEST_SOURCES := dv/unit/model/test_model.c dv/unit/model/slice_check.c

$(MODEL_BUILD)/test_model: $(MODEL_TEST_SOURCES) dv/unit/model/slice_check.h $(MODEL_BUILD)/libbly_model.a
	$(MODEL_CC) $(MODEL_CFLAGS) -o $@ $(MODEL_TEST_SOURCES) $(MODEL_BUILD)/libbly_model.a -lm

# The C decoder is taken as it stands, so a change on either side shows up here.
MODEL_DECODER_SOURCES := $(filter-out %_main.c,$(wildcard dv/decoder/*.c))

$(MODEL_BUILD)/test_cross: dv/unit/model/test_cross.c $(MODEL_DECODER_SOURCES) $(wildcard dv/decoder/*.h) $(MODEL_BUILD)/libbly_model.a
	$(MODEL_CC) -O2 -std=gnu11 -Wall -I$(MODEL_DIR) -Idv/decoder -o $@ $< $(MODEL_DECODER_SOURCES) $(MODEL_BUILD)/libbly_model.a

model-cli: $(MODEL_BUILD)/bly_venc_model

unit-model: $(MODEL_BUILD)/test_model $(MODEL_BUILD)/bly_venc_model $(MODEL_BUILD)/test_cross
	$(MODEL_BUILD)/test_model
	$(MODEL_BUILD)/test_cross
	$(MODEL_BUILD)/bly_venc_model -b 32 -q 40 dv/tests/cases/gradient_256x64_10.pgm $(MODEL_BUILD)/gradient.slices
	$(MODEL_BUILD)/bly_venc_model -b 24 -q 30 -t 15 -M -T -D -I dv/tests/cases/text_200x40_8.pgm $(MODEL_BUILD)/text.slices

.DEFAULT_GOAL := $(MODEL_SAVED_GOAL)
