# Fixed-point accuracy against the floating-point model, not run in CI

ACCURACY_DIR     := build/accuracy
ACCURACY_CASES   := dv/tests/cases
ACCURACY_BUILDER := $(ACCURACY_DIR)/srg_frames
ACCURACY_CLI     := $(ACCURACY_DIR)/srg_model_cli
ACCURACY_SRCS    := $(filter-out %_cli.c,$(wildcard dv/model/srg_model_*.c))
# Run only the points around FER 1e-2, about 1,000 frames each, to finish within an hour on
# a shared machine. A wider sweep such as 2.9 to 3.9 dB with 100 batches takes well over an hour there.
ACCURACY_POINTS  ?= 3.2 3.3 3.4 3.5
ACCURACY_BATCHES ?= 34
ACCURACY_ERRORS  ?= 60
ACCURACY_SEED    ?= 1
ACCURACY_JOBS    ?= $(shell nproc)

.PHONY: accuracy

$(ACCURACY_BUILDER): dv/model/srg_frames.c
	@mkdir -p $(ACCURACY_DIR)
	gcc -std=c99 -O2 -Wall -Wextra -o $@ $< -lm

$(ACCURACY_CLI): dv/model/srg_model_cli.c $(ACCURACY_SRCS) dv/model/srg_model.h
	@mkdir -p $(ACCURACY_DIR)
	gcc -O2 -std=c99 -Wall -Wextra -Werror -Idv/model -o $@ dv/model/srg_model_cli.c $(ACCURACY_SRCS)

# Sweep both models and write dv/accuracy/results.rst (at most ACCURACY_BATCHES batches of 30 frames a point)
accuracy: $(ACCURACY_BUILDER) $(ACCURACY_CLI)
	@rm -rf $(ACCURACY_DIR)/work
	@{ python3 dv/accuracy/accuracy.py --code t10240 --isi ftn080_m3 --outer 4 --inner 2 \
	    --ebn0 $(ACCURACY_POINTS) --max-batches $(ACCURACY_BATCHES) --errors $(ACCURACY_ERRORS) \
	    --seed $(ACCURACY_SEED) --jobs $(ACCURACY_JOBS) --builder $(ACCURACY_BUILDER) \
	    --cli $(ACCURACY_CLI) --work $(ACCURACY_DIR)/work --results dv/accuracy/results.rst 2>&1; \
	    echo $$? > $(ACCURACY_DIR)/rc; } | tee $(ACCURACY_DIR)/accuracy.log
	@exit $$(cat $(ACCURACY_DIR)/rc)
