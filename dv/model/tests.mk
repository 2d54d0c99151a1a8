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

# Coder, expander and soft levels as a library for the check against the guide
MODEL_XCODE_LIB := $(MODEL_DIR)/libsrg_xcode.so

$(MODEL_XCODE_LIB): dv/model/srg_model_xcode.c dv/model/srg_model_eq.c dv/model/srg_model.h
	@mkdir -p $(MODEL_DIR)
	gcc $(MODEL_CFLAGS) -shared -fPIC -Idv/model -o $@ dv/model/srg_model_xcode.c dv/model/srg_model_eq.c

# Verilator compiles DPI sources as C++, so the model must also build as C++
test-model: $(MODEL_TEST) $(MODEL_XCODE_LIB)
	@echo "model: checking that the DPI sources also compile as C++"
	g++ -x c++ -std=c++11 -Wall -Wextra -Werror -fsyntax-only -Idv/model $(MODEL_SRCS)
	$(MODEL_TEST) $(MODEL_DIR) $(MODEL_CASES)
	@echo "model: exchange codes against the tables and rule of the algorithm guide"
	python3 dv/model/test_xcode_spec.py $(MODEL_XCODE_LIB)

# Frames from the test frame builder, decoded by the model
#
# The builder encodes random information bits, so this compares two
# independent programs. Frames are at 10 dB Eb/N0, where every frame of these
# codes should converge.
MODEL_CLI        := $(MODEL_DIR)/srg_model_cli
MODEL_BUILDER    := $(MODEL_DIR)/srg_frames
MODEL_CASE_DIR   := dv/tests/cases
MODEL_FULL_CODES := c64_z32 c320_z32 c576_z96 c1088_l32 c1792_z224 r05_2048 r05_8192 t10240 n16384
MODEL_RED_CODES  := c64_z32 c192_z96 c640_z160 c960_z192 c1536_z256 r05_2048

TESTS += model_frames

.PHONY: test-model_frames

$(MODEL_CLI): dv/model/srg_model_cli.c $(filter-out %srg_dpi.c,$(MODEL_SRCS)) dv/model/srg_model.h
	@mkdir -p $(MODEL_DIR)
	gcc $(MODEL_CFLAGS) -Idv/model -o $@ dv/model/srg_model_cli.c $(filter-out %srg_dpi.c,$(MODEL_SRCS))

$(MODEL_BUILDER): dv/model/srg_frames.c
	@mkdir -p $(MODEL_DIR)
	gcc -std=c99 -O2 -Wall -Wextra -o $@ $< -lm

# Decode the frames of one code and compare (code, isi set, memory)
define model_frames_one
	@$(MODEL_BUILDER) --code $(MODEL_CASE_DIR)/$(1).code --gen $(MODEL_CASE_DIR)/$(1).gen \
	    --isi $(MODEL_CASE_DIR)/$(2).isi --ebn0 10 --seed 7 --frames 2 --mem $(3) \
	    --out $(MODEL_DIR)/frames/$(1)_m$(3) > /dev/null
	@sigma=$$(grep -v '^//' $(MODEL_DIR)/frames/$(1)_m$(3).sigma | head -1); \
	 for fr in 0 1; do \
	     prefix=$(MODEL_DIR)/frames/$(1)_m$(3)_$$fr; \
	     $(MODEL_CLI) --code $(MODEL_CASE_DIR)/$(1).code --isi $(MODEL_CASE_DIR)/$(2).isi \
	         --sym $$prefix.sym --desc 00000031$${sigma}000000 --mem $(3) --out $$prefix || exit 1; \
	     stat=$$(cat $$prefix.stat); \
	     if ! cmp -s $$prefix.bits $$prefix.info; then \
	         echo "FAIL $(1) L $(3) frame $$fr: bits differ, status $$stat"; exit 1; fi; \
	     if [ $$(( (0x$$stat >> 19) & 1 )) -ne 1 ]; then \
	         echo "FAIL $(1) L $(3) frame $$fr: not converged, status $$stat"; exit 1; fi; \
	     echo "  ok $(1) L $(3) frame $$fr: status $$stat"; \
	 done

endef

# Extra taps -20+16j, 12-8j, -10+12j and 6-4j after the taps of an ISI set
# (set, words, name)
MODEL_EXTRA_WORDS := f80c10ec fc060cf6
MODEL_EXTRA_CODES := c576_z96 r05_2048

define model_extra_isi
	@{ grep -v '^//' $(MODEL_CASE_DIR)/$(1).isi; printf '%s\n' $(2); } > $(MODEL_DIR)/frames/$(1)_$(3).isi

endef

# Frames through the extra taps: decode with cancellation, and without it as with
# the two-word file (code, isi set, memory)
define model_extra_one
	@$(MODEL_BUILDER) --code $(MODEL_CASE_DIR)/$(1).code --gen $(MODEL_CASE_DIR)/$(1).gen \
	    --isi $(MODEL_DIR)/frames/$(2)_extra.isi --ebn0 10 --seed 7 --frames 2 --mem $(3) \
	    --out $(MODEL_DIR)/frames/$(1)_x$(3) > /dev/null
	@sigma=$$(grep -v '^//' $(MODEL_DIR)/frames/$(1)_x$(3).sigma | head -1); \
	 for fr in 0 1; do \
	     prefix=$(MODEL_DIR)/frames/$(1)_x$(3)_$$fr; \
	     $(MODEL_CLI) --code $(MODEL_CASE_DIR)/$(1).code --isi $(MODEL_DIR)/frames/$(2)_extra.isi \
	         --sym $$prefix.sym --desc 00000037$${sigma}000000 --mem $(3) --out $$prefix || exit 1; \
	     stat=$$(cat $$prefix.stat); \
	     if ! cmp -s $$prefix.bits $$prefix.info; then \
	         echo "FAIL $(1) L $(3) extra frame $$fr: bits differ, status $$stat"; exit 1; fi; \
	     if [ $$(( (0x$$stat >> 19) & 1 )) -ne 1 ]; then \
	         echo "FAIL $(1) L $(3) extra frame $$fr: not converged, status $$stat"; exit 1; fi; \
	     $(MODEL_CLI) --code $(MODEL_CASE_DIR)/$(1).code --isi $(MODEL_DIR)/frames/$(2)_extra.isi \
	         --sym $$prefix.sym --desc 00000037$${sigma}000000 --mem $(3) --no-extra \
	         --out $${prefix}_off || exit 1; \
	     $(MODEL_CLI) --code $(MODEL_CASE_DIR)/$(1).code --isi $(MODEL_CASE_DIR)/$(2).isi \
	         --sym $$prefix.sym --desc 00000037$${sigma}000000 --mem $(3) \
	         --out $${prefix}_two || exit 1; \
	     if ! cmp -s $${prefix}_off.stat $${prefix}_two.stat || ! cmp -s $${prefix}_off.bits $${prefix}_two.bits; then \
	         echo "FAIL $(1) L $(3) extra frame $$fr: --no-extra differs from the two-word file"; exit 1; fi; \
	     if ! cmp -s $${prefix}_off.stat $$prefix.stat; then touch $$prefix.changed; fi; \
	     echo "  ok $(1) L $(3) extra frame $$fr: status $$stat, without cancellation $$(cat $${prefix}_off.stat)"; \
	 done

endef

# A file with two zero extra tap words builds the frames of the two-word file
define model_extra_zero
	@$(MODEL_BUILDER) --code $(MODEL_CASE_DIR)/$(1).code --gen $(MODEL_CASE_DIR)/$(1).gen \
	    --isi $(MODEL_CASE_DIR)/$(2).isi --ebn0 4 --seed 3 --frames 2 --mem $(3) \
	    --out $(MODEL_DIR)/frames/$(1)_two$(3) > /dev/null
	@$(MODEL_BUILDER) --code $(MODEL_CASE_DIR)/$(1).code --gen $(MODEL_CASE_DIR)/$(1).gen \
	    --isi $(MODEL_DIR)/frames/$(2)_zero.isi --ebn0 4 --seed 3 --frames 2 --mem $(3) \
	    --out $(MODEL_DIR)/frames/$(1)_zero$(3) > /dev/null
	@for f in _0.sym _1.sym _0.info _1.info .sigma; do \
	     if ! cmp -s $(MODEL_DIR)/frames/$(1)_two$(3)$$f $(MODEL_DIR)/frames/$(1)_zero$(3)$$f; then \
	         echo "FAIL $(1) L $(3): zero extra tap words change $$f"; exit 1; fi; \
	 done; \
	 echo "  ok $(1) L $(3): zero extra tap words build the same frames"

endef

# Even taps 48-6j, 10+4j, -6+2j and 4-2j with the extra taps above, so that
# clean samples are exact and the estimate must equal the taps
MODEL_EVEN_WORDS := 040afa30 fe0402fa $(MODEL_EXTRA_WORDS)
MODEL_EVEN_FULL  := 040afa30 fe0402fa f80c10ec fc060cf6
MODEL_EVEN_RED   := 040afa30 000002fa f80c10ec fc060cf6

# Clean frames with a preamble give the taps back (memory, periods, ISI_EST, words)
define model_pilot_exact
	@$(MODEL_BUILDER) --code $(MODEL_CASE_DIR)/c576_z96.code --gen $(MODEL_CASE_DIR)/c576_z96.gen \
	    --isi $(MODEL_DIR)/frames/even.isi --ebn0 10 --seed 5 --frames 1 --mem $(1) --clean \
	    --preamble $(2) --out $(MODEL_DIR)/frames/even_m$(1)_p$(2) > /dev/null
	@prefix=$(MODEL_DIR)/frames/even_m$(1)_p$(2); \
	 $(MODEL_CLI) --code $(MODEL_CASE_DIR)/c576_z96.code --isi $(MODEL_DIR)/frames/even.isi \
	     --sym $${prefix}_0.sym --desc 00000037ff005a17 --mem $(1) --est $(3) --out $$prefix || exit 1; \
	 printf '%s\n' $(4) 00005a17 > $$prefix.want; \
	 if ! cmp -s $$prefix.est $$prefix.want; then \
	     echo "FAIL L $(1) M $(2): estimate $$(cat $$prefix.est | tr '\n' ' ')"; exit 1; fi; \
	 echo "  ok L $(1) M $(2): estimate $$(cat $$prefix.est | tr '\n' ' ')"

endef

# Noisy frames with a preamble decode in every mode (code, isi file, memory)
define model_pilot_one
	@$(MODEL_BUILDER) --code $(MODEL_CASE_DIR)/$(1).code --gen $(MODEL_CASE_DIR)/$(1).gen \
	    --isi $(2) --ebn0 10 --seed 9 --frames 2 --mem $(3) --preamble 2 \
	    --out $(MODEL_DIR)/frames/$(1)_p$(3) > /dev/null
	@sigma=$$(grep -v '^//' $(MODEL_DIR)/frames/$(1)_p$(3).sigma | head -1); \
	 for fr in 0 1; do \
	     prefix=$(MODEL_DIR)/frames/$(1)_p$(3)_$$fr; \
	     for est in 11 12 13; do \
	         $(MODEL_CLI) --code $(MODEL_CASE_DIR)/$(1).code --isi $(2) --sym $$prefix.sym \
	             --desc 00000037$${sigma}000000 --mem $(3) --est $$est --out $${prefix}_$$est || exit 1; \
	         stat=$$(cat $${prefix}_$$est.stat); \
	         if ! cmp -s $${prefix}_$$est.bits $$prefix.info; then \
	             echo "FAIL $(1) L $(3) frame $$fr ISI_EST $$est: bits differ, status $$stat"; exit 1; fi; \
	         if [ $$(( (0x$$stat >> 19) & 1 )) -ne 1 ]; then \
	             echo "FAIL $(1) L $(3) frame $$fr ISI_EST $$est: not converged, status $$stat"; exit 1; fi; \
	     done; \
	     $(MODEL_CLI) --code $(MODEL_CASE_DIR)/$(1).code --isi $(2) --sym $$prefix.sym \
	         --desc 00000037$${sigma}000000 --mem $(3) --est 13 --profile-taps --out $${prefix}_own || exit 1; \
	     for f in stat bits est; do \
	         if ! cmp -s $${prefix}_own.$$f $${prefix}_11.$$f; then \
	             echo "FAIL $(1) L $(3) frame $$fr: --profile-taps differs from mode 1 in .$$f"; exit 1; fi; \
	     done; \
	     echo "  ok $(1) L $(3) frame $$fr: modes 1 to 3 $$(cat $${prefix}_11.stat) $$(cat $${prefix}_12.stat) $$(cat $${prefix}_13.stat), estimate $$(head -2 $${prefix}_13.est | tr '\n' ' ')"; \
	 done

endef

# A preamble leaves the information bits alone, and on a channel without memory
# the data samples too
define model_pilot_data
	@$(MODEL_BUILDER) --code $(MODEL_CASE_DIR)/c576_z96.code --gen $(MODEL_CASE_DIR)/c576_z96.gen \
	    --isi $(MODEL_CASE_DIR)/noisi.isi --ebn0 3 --seed 4 --frames 2 \
	    --out $(MODEL_DIR)/frames/plain > /dev/null
	@for periods in 1 2 4 8; do \
	     $(MODEL_BUILDER) --code $(MODEL_CASE_DIR)/c576_z96.code --gen $(MODEL_CASE_DIR)/c576_z96.gen \
	         --isi $(MODEL_CASE_DIR)/noisi.isi --ebn0 3 --seed 4 --frames 2 --preamble $$periods \
	         --out $(MODEL_DIR)/frames/pre$$periods > /dev/null; \
	     for fr in 0 1; do \
	         if ! cmp -s $(MODEL_DIR)/frames/plain_$$fr.info $(MODEL_DIR)/frames/pre$${periods}_$$fr.info || \
	            ! tail -n 288 $(MODEL_DIR)/frames/pre$${periods}_$$fr.sym | cmp -s - $(MODEL_DIR)/frames/plain_$$fr.sym; then \
	             echo "FAIL M $$periods frame $$fr: the preamble changes the data"; exit 1; fi; \
	         if [ $$(wc -l < $(MODEL_DIR)/frames/pre$${periods}_$$fr.sym) -ne $$((288 + 8 + 16 * periods)) ]; then \
	             echo "FAIL M $$periods frame $$fr: wrong sample count"; exit 1; fi; \
	     done; \
	 done; \
	 echo "  ok preambles of 1, 2, 4 and 8 periods leave the bits and data samples unchanged"

endef

# Exchange options of the command line on frames of several passes. LAMBDA_E
# given first must reach the equalizer side: the table 0 to 14 and 31 has no
# ties, so the direction that takes it counts none.
MODEL_TABLE_E     := 0,1,2,3,4,5,6,7,9,11,13,15,18,21,25,31
MODEL_TABLE_D     := 0,2,4,6,8,10,12,14,16,18,20,22,24,26,28,31
MODEL_TABLE_NOTIE := 0,1,2,3,4,5,6,7,8,9,10,11,12,13,14,31

define model_xc_options
	@$(MODEL_BUILDER) --code $(MODEL_CASE_DIR)/c576_z96.code --gen $(MODEL_CASE_DIR)/c576_z96.gen \
	    --isi $(MODEL_CASE_DIR)/ftn080_m3.isi --ebn0 1.5 --seed 5 --frames 4 --mem 3 \
	    --out $(MODEL_DIR)/frames/xc > /dev/null
	@sigma=$$(grep -v '^//' $(MODEL_DIR)/frames/xc.sigma | head -1); \
	 ties() { awk -v side=$$2 '$$1 == side { s = 0; for (i = 5; i <= 19; i++) s += $$i; print s }' $$1.xc; }; \
	 counted() { awk '{ for (i = 3; i <= NF; i++) if ($$i ~ /^[0-9]+$$/) s += $$i } END { print s + 0 }' $$1.xc; }; \
	 same() { cmp -s $$1.stat $$2.stat && cmp -s $$1.bits $$2.bits; }; \
	 changed_e=0; changed_d=0; changed_full=0; \
	 for fr in 0 1 2 3; do \
	     prefix=$(MODEL_DIR)/frames/xc_$$fr; \
	     run() { out=$$1; shift; $(MODEL_CLI) --code $(MODEL_CASE_DIR)/c576_z96.code \
	         --isi $(MODEL_CASE_DIR)/ftn080_m3.isi --sym $$prefix.sym --desc 00000037$${sigma}000000 \
	         --mem 3 --counts --out $$prefix.$$out "$$@" || exit 1; }; \
	     run plain; \
	     run spec --tables $(MODEL_TABLE_E)/$(MODEL_TABLE_D); \
	     run notie_e --tables $(MODEL_TABLE_NOTIE)/$(MODEL_TABLE_D); \
	     run notie_d --tables $(MODEL_TABLE_E)/$(MODEL_TABLE_NOTIE); \
	     run full --store-6bit; \
	     if ! same $$prefix.plain $$prefix.spec || ! cmp -s $$prefix.plain.xc $$prefix.spec.xc; then \
	         echo "FAIL frame $$fr: --tables with the specification tables differs from the default"; exit 1; fi; \
	     if [ $$(ties $$prefix.plain E) -eq 0 ] || [ $$(ties $$prefix.plain D) -eq 0 ]; then \
	         echo "FAIL frame $$fr: no ties on one side, the frame shows nothing"; exit 1; fi; \
	     if [ $$(ties $$prefix.notie_e E) -ne 0 ] || [ $$(ties $$prefix.notie_e D) -eq 0 ]; then \
	         echo "FAIL frame $$fr: the first table of --tables did not reach the equalizer side alone"; exit 1; fi; \
	     if [ $$(ties $$prefix.notie_d D) -ne 0 ] || [ $$(ties $$prefix.notie_d E) -eq 0 ]; then \
	         echo "FAIL frame $$fr: the second table of --tables did not reach the decoder side alone"; exit 1; fi; \
	     if [ $$(counted $$prefix.full) -ne 0 ]; then \
	         echo "FAIL frame $$fr: --store-6bit counted coded writes"; exit 1; fi; \
	     same $$prefix.plain $$prefix.notie_e || changed_e=$$((changed_e + 1)); \
	     same $$prefix.plain $$prefix.notie_d || changed_d=$$((changed_d + 1)); \
	     same $$prefix.plain $$prefix.full || changed_full=$$((changed_full + 1)); \
	     echo "  ok frame $$fr: status $$(cat $$prefix.plain.stat), other LAMBDA_E $$(cat $$prefix.notie_e.stat), other LAMBDA_D $$(cat $$prefix.notie_d.stat), 6-bit $$(cat $$prefix.full.stat)"; \
	 done; \
	 echo "  frames changed by the other LAMBDA_E $$changed_e, by the other LAMBDA_D $$changed_d, by 6-bit storage $$changed_full"; \
	 if [ $$changed_e -eq 0 ] || [ $$changed_d -eq 0 ] || [ $$changed_full -eq 0 ]; then \
	     echo "FAIL an exchange option changed no frame"; exit 1; fi

endef

# 8PSK frames at 14 dB through extra taps -10+8j, 6-4j, -5+6j and 3-2j, half those
# of the QPSK frames, because on a first pass all five cancelled taps reach the
# trellis as noise (code, isi file, memory, preamble periods or 0, ISI_EST value)
MODEL_PSK8_WORDS      := fc0608f6 fe0306fb
MODEL_PSK8_FULL_CODES := c576_z96 r05_2048 t10240
MODEL_PSK8_RED_CODES  := c192_z96 c640_z160 r05_2048

define model_psk8_one
	@$(MODEL_BUILDER) --code $(MODEL_CASE_DIR)/$(1).code --gen $(MODEL_CASE_DIR)/$(1).gen \
	    --isi $(2) --ebn0 14 --seed 7 --frames 2 --mem $(3) --8psk \
	    $(if $(filter-out 0,$(4)),--preamble $(4)) --out $(MODEL_DIR)/frames/$(1)_p$(3)_$(4) > /dev/null
	@sigma=$$(grep -v '^//' $(MODEL_DIR)/frames/$(1)_p$(3)_$(4).sigma | head -1); \
	 for fr in 0 1; do \
	     prefix=$(MODEL_DIR)/frames/$(1)_p$(3)_$(4)_$$fr; \
	     $(MODEL_CLI) --code $(MODEL_CASE_DIR)/$(1).code --isi $(2) --sym $$prefix.sym \
	         --desc 00000037$${sigma}000000 --mem $(3) --8psk --est $(5) --out $$prefix || exit 1; \
	     stat=$$(cat $$prefix.stat); \
	     if ! cmp -s $$prefix.bits $$prefix.info; then \
	         echo "FAIL $(1) L $(3) 8PSK frame $$fr: bits differ, status $$stat"; exit 1; fi; \
	     if [ $$(( (0x$$stat >> 19) & 1 )) -ne 1 ]; then \
	         echo "FAIL $(1) L $(3) 8PSK frame $$fr: not converged, status $$stat"; exit 1; fi; \
	     echo "  ok $(1) L $(3) 8PSK frame $$fr, $$(grep -cv '^$$' $$prefix.sym) samples: status $$stat"; \
	 done

endef

test-model_frames: $(MODEL_CLI) $(MODEL_BUILDER)
	@rm -rf $(MODEL_DIR)/frames
	@mkdir -p $(MODEL_DIR)/frames
	@echo "model_frames: decoding builder frames at 10 dB, full build"
	$(foreach c,$(MODEL_FULL_CODES),$(call model_frames_one,$(c),ftn080_m3,3))
	@echo "model_frames: decoding builder frames at 10 dB, reduced build"
	$(foreach c,$(MODEL_RED_CODES),$(call model_frames_one,$(c),ftn080_m2,2))
	@echo "model_frames: frames through extra taps at 10 dB"
	$(call model_extra_isi,ftn080_m3,$(MODEL_EXTRA_WORDS),extra)
	$(call model_extra_isi,ftn080_m2,$(MODEL_EXTRA_WORDS),extra)
	$(call model_extra_isi,ftn080_m3,00000000 00000000,zero)
	$(call model_extra_isi,ftn080_m2,00000000 00000000,zero)
	$(foreach c,$(MODEL_EXTRA_CODES),$(call model_extra_one,$(c),ftn080_m3,3))
	$(foreach c,$(MODEL_EXTRA_CODES),$(call model_extra_one,$(c),ftn080_m2,2))
	@changed=$$(ls $(MODEL_DIR)/frames | grep -c '\.changed$$'); \
	 echo "  $$changed extra-tap frames decode differently without cancellation"; \
	 if [ $$changed -eq 0 ]; then echo "FAIL extra-tap frames never exercise cancellation"; exit 1; fi
	$(call model_extra_zero,c576_z96,ftn080_m3,3)
	$(call model_extra_zero,r05_2048,ftn080_m2,2)
	@echo "model_frames: estimates from clean frames with a preamble"
	@printf '%s\n' $(MODEL_EVEN_WORDS) > $(MODEL_DIR)/frames/even.isi
	$(call model_pilot_exact,3,1,03,$(MODEL_EVEN_FULL))
	$(call model_pilot_exact,3,8,33,$(MODEL_EVEN_FULL))
	$(call model_pilot_exact,2,2,13,$(MODEL_EVEN_RED))
	$(call model_pilot_exact,2,4,23,$(MODEL_EVEN_RED))
	@echo "model_frames: frames with a preamble at 10 dB in modes 1 to 3"
	$(call model_pilot_one,c576_z96,$(MODEL_DIR)/frames/ftn080_m3_extra.isi,3)
	$(call model_pilot_one,r05_2048,$(MODEL_DIR)/frames/ftn080_m2_extra.isi,2)
	$(call model_pilot_one,r05_2048,$(MODEL_CASE_DIR)/ftn080_m3.isi,3)
	$(call model_pilot_data)
	@echo "model_frames: 8PSK frames through extra taps at 14 dB"
	$(call model_extra_isi,ftn080_m3,$(MODEL_PSK8_WORDS),psk8)
	$(call model_extra_isi,ftn080_m2,$(MODEL_PSK8_WORDS),psk8)
	$(foreach c,$(MODEL_PSK8_FULL_CODES),$(call model_psk8_one,$(c),$(MODEL_DIR)/frames/ftn080_m3_psk8.isi,3,0,0))
	$(foreach c,$(MODEL_PSK8_RED_CODES),$(call model_psk8_one,$(c),$(MODEL_DIR)/frames/ftn080_m2_psk8.isi,2,0,0))
	@echo "model_frames: 8PSK frames with a QPSK preamble of two periods in mode 3"
	$(call model_psk8_one,c576_z96,$(MODEL_DIR)/frames/ftn080_m3_psk8.isi,3,2,13)
	$(call model_psk8_one,r05_2048,$(MODEL_DIR)/frames/ftn080_m2_psk8.isi,2,2,13)
	@echo "model_frames: exchange options of the command line at 1.5 dB"
	$(call model_xc_options)
	@echo "model_frames: passed"

# Floating-point model: tap estimation, frame taps and the estimate of the
# bit-exact model on the builder's frames
TESTS += model_float

# Build the command line and the builder before the tests run in parallel,
# because model_frames and model_float both use them and would otherwise
# race to write them.
TEST_PREP += $(MODEL_CLI) $(MODEL_BUILDER)

.PHONY: test-model_float

test-model_float: $(MODEL_CLI) $(MODEL_BUILDER)
	@rm -rf $(MODEL_DIR)/float
	python3 dv/model/test_float_model.py $(MODEL_DIR) $(MODEL_DIR)/float
