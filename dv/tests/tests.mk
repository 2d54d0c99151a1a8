# Test frames and code profiles

FRAMES_DIR   := build/frames
FRAMES_BIN   := $(FRAMES_DIR)/srg_frames
FRAMES_CASES := dv/tests/cases
FRAMES_CODES := $(filter-out bad_%,$(basename $(notdir $(wildcard $(FRAMES_CASES)/*.code))))
FRAMES_BAD   := $(basename $(notdir $(wildcard $(FRAMES_CASES)/bad_*.code)))

TESTS += frames

$(FRAMES_BIN): dv/model/srg_frames.c
	@mkdir -p $(FRAMES_DIR)
	gcc -std=c99 -O2 -Wall -Wextra -o $@ $< -lm

# Run one code through the builder and count the output lines
# (code, isi set, memory, extra options, tag)
define frames_one
	@$(FRAMES_BIN) --code $(FRAMES_CASES)/$(1).code --gen $(FRAMES_CASES)/$(1).gen \
	    --isi $(FRAMES_CASES)/$(2).isi --ebn0 10 --seed 1 --frames 1 --mem $(3) $(4) \
	    --out $(FRAMES_DIR)/test/$(1)_$(5) > /dev/null
	@hdr=$$(grep -v '^//' $(FRAMES_CASES)/$(1).code | head -1); \
	 z=$$(( (0x$$hdr & 15) * 32 )); nb=$$(( (0x$$hdr >> 4) & 127 )); mb=$$(( (0x$$hdr >> 11) & 31 )); \
	 syms=$$(grep -c . $(FRAMES_DIR)/test/$(1)_$(5)_0.sym); \
	 words=$$(grep -c . $(FRAMES_DIR)/test/$(1)_$(5)_0.info); \
	 sigma=$$(grep -v '^//' $(FRAMES_DIR)/test/$(1)_$(5).sigma | grep -c '^[0-9a-f][0-9a-f]$$'); \
	 if [ $$syms -ne $$((nb * z / 2)) ] || [ $$words -ne $$(((nb - mb) * z / 32)) ] || [ $$sigma -ne 1 ]; then \
	     echo "FAIL $(1) $(5): $$syms symbols, $$words info words, $$sigma sigma lines"; exit 1; \
	 fi; \
	 echo "  ok $(1) $(5): $$syms symbols, $$words info words"

endef

test-frames: $(FRAMES_BIN)
	@if [ $(words $(FRAMES_CODES)) -lt 14 ] || [ $(words $(FRAMES_BAD)) -lt 13 ]; then \
	     echo "FAIL frames: $(words $(FRAMES_CODES)) codes and $(words $(FRAMES_BAD)) illegal profiles found"; exit 1; fi
	@rm -rf $(FRAMES_DIR)/test
	@mkdir -p $(FRAMES_DIR)/test
	@echo "frames: encoding one frame of each code (codeword parity checked by the builder)"
	$(foreach c,$(FRAMES_CODES),$(call frames_one,$(c),ftn080_m3,3,,m3))
	$(foreach c,$(FRAMES_CODES),$(call frames_one,$(c),ftn070_m3,3,--clean,clean))
	$(foreach c,$(FRAMES_CODES),$(call frames_one,$(c),ftn080_rot_m3,3,--rails,rails))
	@echo "frames: reduced build, codes of N up to 2048"
	@for c in $(FRAMES_CODES); do \
	     full=$$($(FRAMES_BIN) --check $(FRAMES_CASES)/$$c.code --mem 3); \
	     reduced=$$($(FRAMES_BIN) --check $(FRAMES_CASES)/$$c.code --mem 2); \
	     if [ "$$full" != 0000 ]; then echo "FAIL $$c: CHECK_ERR $$full in the full build"; exit 1; fi; \
	     if [ "$$reduced" = 0000 ]; then \
	         $(FRAMES_BIN) --code $(FRAMES_CASES)/$$c.code --gen $(FRAMES_CASES)/$$c.gen \
	             --isi $(FRAMES_CASES)/ftn080_m2.isi --ebn0 10 --seed 2 --frames 1 --mem 2 \
	             --out $(FRAMES_DIR)/test/$${c}_m2 > /dev/null || exit 1; \
	         echo "  ok $$c m2"; \
	     elif [ "$$reduced" = 0008 ]; then \
	         echo "  ok $$c exceeds the reduced build (CHECK_ERR 0008)"; \
	     else echo "FAIL $$c: CHECK_ERR $$reduced in the reduced build"; exit 1; fi; \
	 done
	@echo "frames: illegal profiles"
	@for b in $(FRAMES_BAD); do \
	     f=$(FRAMES_CASES)/$$b.code; \
	     bit=$$(sed -n 's|^// illegal profile for check \([0-9]*\):.*|\1|p' $$f); \
	     want_full=$$(sed -n 's|^// expected CHECK_ERR full 0x\([0-9a-f]*\) reduced.*|\1|p' $$f); \
	     want_reduced=$$(sed -n 's|^// expected CHECK_ERR full .* reduced 0x\([0-9a-f]*\)$$|\1|p' $$f); \
	     full=$$($(FRAMES_BIN) --check $$f --mem 3); \
	     reduced=$$($(FRAMES_BIN) --check $$f --mem 2); \
	     if [ -z "$$bit" ] || [ -z "$$want_full" ] || [ -z "$$want_reduced" ]; then \
	         echo "FAIL $$b: no expected mask in the file"; exit 1; fi; \
	     if [ "$$full" != "$$want_full" ] || [ "$$reduced" != "$$want_reduced" ]; then \
	         echo "FAIL $$b: CHECK_ERR $$full/$$reduced, expected $$want_full/$$want_reduced"; exit 1; fi; \
	     if [ $$(( (0x$$full | 0x$$reduced) >> bit & 1 )) -ne 1 ]; then \
	         echo "FAIL $$b: check $$bit not raised"; exit 1; fi; \
	     echo "  ok $$b: check $$bit, CHECK_ERR full $$full reduced $$reduced"; \
	 done
	@echo "frames: Python profile checks against the builder's"
	@for mem in 3 2; do \
	     python3 dv/model/float_model.py check --mem $$mem $(FRAMES_CASES)/*.code > $(FRAMES_DIR)/test/check_py_$$mem.txt || exit 1; \
	     for f in $(FRAMES_CASES)/*.code; do echo "$$($(FRAMES_BIN) --check $$f --mem $$mem) $$f"; done \
	         > $(FRAMES_DIR)/test/check_c_$$mem.txt; \
	     if ! diff $(FRAMES_DIR)/test/check_py_$$mem.txt $(FRAMES_DIR)/test/check_c_$$mem.txt; then \
	         echo "FAIL Python and C profile checks differ for memory $$mem"; exit 1; fi; \
	     echo "  ok memory $$mem: $$(grep -c . $(FRAMES_DIR)/test/check_c_$$mem.txt) profiles agree"; \
	 done
	@echo "frames: passed"

# Frames that the top-level tests picked for a behaviour, decoded with the
# model's command line as the tests send them. The run fails as soon as a
# frame has lost its behaviour, for example after a change of the exchange
# tables, without waiting for a simulator.
TESTS += picks

test-picks: $(MODEL_CLI) $(MODEL_BUILDER)
	@echo "picks: decoding the picked frames of the top-level tests"
	python3 $(FRAMES_CASES)/pick_frames.py --bin $(MODEL_DIR) --jobs 2

# Floating-point frame error rate of the throughput code, not run in CI
FER_POINTS ?= 2.5 2.75 3.0 3.25 3.5 3.75 4.0 5.0 6.0
FER_FRAMES ?= 1024
FER_ERRORS ?= 100
FER_JOBS   ?= $(shell nproc)
frames-fer:
	@mkdir -p $(FRAMES_DIR)/fer
	@{ python3 dv/model/float_model.py fer --code t10240 --isi ftn080_m3 --ebn0 $(FER_POINTS) \
	    --frames $(FER_FRAMES) --errors $(FER_ERRORS) --jobs $(FER_JOBS) 2>&1; \
	    echo $$? > $(FRAMES_DIR)/fer/rc; } \
	    | tee $(FRAMES_DIR)/fer/t10240_ftn080_m3.log
	@exit $$(cat $(FRAMES_DIR)/fer/rc)

# Regenerate the committed codes and tap sets (needs PyPI packages)
frames-regen:
	python3 -m venv $(FRAMES_DIR)/venv
	$(FRAMES_DIR)/venv/bin/pip install -q galois numpy scipy
	$(FRAMES_DIR)/venv/bin/python $(FRAMES_CASES)/gen_codes.py
	$(FRAMES_DIR)/venv/bin/python $(FRAMES_CASES)/gen_taps.py

.PHONY: test-frames test-picks frames-regen frames-fer
