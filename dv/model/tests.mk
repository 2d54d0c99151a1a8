# Reference model self-test

MODEL_DIR    := build/model
MODEL_SRCS   := $(filter-out %_cli.c,$(wildcard dv/model/srg_model_*.c)) dv/model/srg_dpi.c
MODEL_CFLAGS := -O2 -std=c99 -Wall -Wextra -Werror
MODEL_TEST   := $(MODEL_DIR)/test_model
MODEL_CASES  := $(wildcard dv/tests/cases/*.code) $(wildcard dv/tests/cases/*.isi)

TESTS += model

.PHONY: test-model

$(MODEL_TEST): dv/model/test_model.c $(MODEL_SRCS) dv/model/srg_model.h
	@mkdir -p $(MODEL_DIR)
	gcc $(MODEL_CFLAGS) -Idv/model -o $@ dv/model/test_model.c $(MODEL_SRCS)

test-model: $(MODEL_TEST)
	$(MODEL_TEST) $(MODEL_DIR) $(MODEL_CASES)
