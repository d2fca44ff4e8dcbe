# Reference model build and self-test

MODEL_DIR := $(patsubst %/,%,$(dir $(lastword $(MAKEFILE_LIST))))
BUILD ?= build
MODEL_BUILD := $(abspath $(BUILD))/model
MODEL_CC ?= cc
MODEL_CFLAGS ?= -std=c99 -O2 -g -Wall -Wextra -fPIC
MODEL_SRCS := $(addprefix $(MODEL_DIR)/,rsl_code.c rsl_alpha.c rsl_dct.c rsl_rate.c rsl_encode.c rsl_decode.c rsl_proxy.c)
MODEL_HDRS := $(addprefix $(MODEL_DIR)/,rsl_model.h rsl_internal.h)
MODEL_OBJS := $(patsubst $(MODEL_DIR)/%.c,$(MODEL_BUILD)/%.o,$(MODEL_SRCS))
MODEL_LIB := $(MODEL_BUILD)/librsl_model.a
MODEL_TOOL := $(MODEL_BUILD)/rslenc
MODEL_TEST := $(MODEL_BUILD)/rsl_model_test
MODEL_RATE_TEST := $(MODEL_BUILD)/rsl_rate_test

.PHONY: model-tools test-model fill alpha-longest

model-tools: $(MODEL_LIB) $(MODEL_TOOL)

$(MODEL_BUILD)/%.o: $(MODEL_DIR)/%.c $(MODEL_HDRS)
	@mkdir -p $(MODEL_BUILD)
	$(MODEL_CC) $(MODEL_CFLAGS) -c $< -o $@

$(MODEL_LIB): $(MODEL_OBJS)
	rm -f $@
	ar rcs $@ $^

$(MODEL_TOOL): $(MODEL_DIR)/rslenc.c $(MODEL_LIB)
	$(MODEL_CC) $(MODEL_CFLAGS) $< $(MODEL_LIB) -lm -o $@

$(MODEL_TEST): $(MODEL_DIR)/rsl_model_test.c $(MODEL_LIB)
	$(MODEL_CC) $(MODEL_CFLAGS) -I$(MODEL_DIR) $< $(MODEL_LIB) -lm -o $@

$(MODEL_RATE_TEST): $(MODEL_DIR)/rsl_rate_test.c $(MODEL_LIB)
	$(MODEL_CC) $(MODEL_CFLAGS) -I$(MODEL_DIR) $< $(MODEL_LIB) -lm -o $@

test-model: $(MODEL_TOOL) $(MODEL_TEST) $(MODEL_RATE_TEST)
	python3 $(MODEL_DIR)/test_model.py --build $(MODEL_BUILD)

# Mean slice fill over the clip set, outside CI
fill: $(MODEL_TOOL)
	python3 $(MODEL_DIR)/fill.py --build $(MODEL_BUILD)

# Longest alpha codes and the largest slices with alpha
alpha-longest: $(MODEL_TEST)
	$(MODEL_TEST) --alpha-longest
