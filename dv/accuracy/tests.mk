# Fixed-point accuracy against the floating-point model, not run in CI

ACCURACY_DIR     := build/accuracy
ACCURACY_CASES   := dv/tests/cases
ACCURACY_BUILDER := $(ACCURACY_DIR)/srg_frames
ACCURACY_CLI     := $(ACCURACY_DIR)/srg_model_cli
ACCURACY_SRCS    := $(filter-out %_cli.c,$(wildcard dv/model/srg_model_*.c))

# Points of each code and model, placed around FER 1e-2 by a short sweep.
# Each point runs until it holds ACCURACY_ERRORS frame errors, and points
# above the first one below FER 1e-2 are skipped. The floating-point model has
# not changed since the sections of ACCURACY_RESULTS were written, so its
# points are carried from there (--carry). The release section was written
# before the floating-point model last changed, so make accuracy runs one of
# its points again (--recheck) and fails unless the counts are the same. The
# float= lists only name the points carried.
# fixed-6bit= is the bit-exact model with 6-bit exchange storage, which gives
# the cost of the exchange codes.
ACCURACY_CODES           ?= t10240 r05_8192
ACCURACY_POINTS_t10240   ?= float=3.20,3.30,3.36 fixed=3.30,3.34,3.37,3.40 fixed-6bit=3.30,3.34,3.37
ACCURACY_POINTS_r05_8192 ?= float=2.70,2.75,2.80,3.00 fixed=2.80,2.95,3.00,3.10 \
                            fixed-6bit=2.80,2.95,3.00,3.10
ACCURACY_ERRORS          ?= 100
ACCURACY_BATCHES         ?= 1000
ACCURACY_SEED            ?= 1
ACCURACY_JOBS            ?= 5
ACCURACY_RESULTS         ?= dv/accuracy/results.rst

# ACCURACY_MINUTES stops new batches after that many minutes and reports what
# was reached. Batch results stay in build/accuracy/batches, so a rerun with
# the same settings resumes, and ACCURACY_MINUTES=0 only writes the report.
ACCURACY_MINUTES         ?=

# Cancellation run: the tightest set with extra taps, with and without them
# in the receiver. Point lists may add float-noextra=E,E and fixed-noextra=E,E
# beside float= and fixed=.
CANCEL_CODES           ?= t10240 r05_8192
CANCEL_ISI             ?= ftn050_m3
CANCEL_POINTS_t10240   ?= float=4.76,4.80,4.83,4.86,4.90 fixed=4.74,4.77,4.80,4.84,4.88 \
                          fixed-noextra=4.83,4.86,4.90,4.94,4.98
CANCEL_POINTS_r05_8192 ?= float=3.70,3.80,3.90,4.00,4.10 fixed=3.80,3.90,4.00,4.10 \
                          float-noextra=3.70,3.80,3.90,4.00,4.10 fixed-noextra=3.90,4.00,4.10,4.20

# Tap estimation run: mode 3 with a preamble of ESTIMATE_PERIODS, the profile's
# taps on the same frames (fixed-profile=E,E) and the short preamble of M = 2
# (fixed-m2=E,E) beside float= and fixed=.
ESTIMATE_CODES           ?= t10240 r05_8192
ESTIMATE_ISI             ?= ftn050_m3
ESTIMATE_MODE            ?= 3
ESTIMATE_PERIODS         ?= 8
ESTIMATE_POINTS_t10240   ?= float=5.10,5.13,5.16,5.20 fixed=5.10,5.13,5.16,5.20 \
                            fixed-profile=4.77,4.80,4.84,4.88 fixed-m2=6.05,6.10,6.15,6.20,6.25
ESTIMATE_POINTS_r05_8192 ?= float=4.00,4.10,4.20,4.30,4.40,4.50 fixed=4.10,4.20,4.30,4.40 \
                            fixed-profile=3.75,3.80,3.85,3.90 fixed-m2=5.20,5.30,5.40,5.50,5.60

# 8PSK run: the bit-exact model against the floating-point reduced-state
# receiver on the 8PSK tap set, and on the first code the floating-point
# full-state receiver (float-full=E,E), which is reported and not checked.
# Points run in list order, so each list starts at the last point expected
# above FER 1e-2 and the points after it are fallbacks. On t10240, probes of
# 10 frame errors a point with the batch seeds of this run and the first
# run's 100-error points put FER 1e-2 between 5.80 and 5.85 dB in floating
# point (1.97e-2 and 8.89e-3) and between 5.90 and 5.95 dB in the bit-exact
# model (1.42e-2 and 6.7e-3), so the first run's points below those pairs
# (floating point 5.70 dB, bit-exact 5.80 dB) were dropped. On r05_8192 the FER of both models falls
# slowly: probes gave 5.2e-2 at 3.70 dB to 1.67e-2 at 4.10 dB in floating
# point and 3.7e-2 at 4.00 dB to 1.85e-2 at 4.40 dB in the bit-exact model,
# and the first run's 20-error points lay at 9.66e-3 (4.20 dB) and 9.80e-3
# (4.50 dB), almost on the target. The second run therefore put the upper
# point of each model 0.15 to 0.2 dB above the lower one, where FER was
# expected near 7e-3: floating point 4.10 and 4.25 dB, bit-exact 4.40 and
# 4.60 dB. Floating point still gave 1.07e-2 at 4.25 dB after 100 errors, so
# its next point was placed at 4.35 dB, where the slope from 4.10 dB put FER
# near 7e-3, rather than at 4.40 dB, which would take more frames. The
# fallbacks after the third point were not needed. fixed-6bit= is the bit-exact
# model with 6-bit exchange storage at the bit-exact points, which gives the
# cost of the exchange codes. The full-state points are the floating-point
# bracketing pair, so the two receivers decode the same frames.
PSK8_CODES           ?= t10240 r05_8192
PSK8_ISI             ?= ftn080_psk8_m3
PSK8_POINTS_t10240   ?= float=5.80,5.85,5.90 fixed=5.90,5.95,6.00 float-full=5.80,5.85
PSK8_POINTS_r05_8192 ?= float=4.10,4.25,4.35,4.45 fixed=4.40,4.60,4.70,4.80 \
                        fixed-6bit=4.40,4.60

accuracy_vars = ACCURACY_CODES='$(ACCURACY_CODES)' \
    $(foreach code,$(ACCURACY_CODES),ACCURACY_POINTS_$(code)='$(ACCURACY_POINTS_$(code))') \
    ACCURACY_ERRORS=$(ACCURACY_ERRORS) ACCURACY_BATCHES=$(ACCURACY_BATCHES) ACCURACY_SEED=$(ACCURACY_SEED)

cancel_vars = CANCEL_CODES=$(1) CANCEL_ISI=$(CANCEL_ISI) CANCEL_POINTS_$(1)='$(CANCEL_POINTS_$(1))' \
    ACCURACY_ERRORS=$(ACCURACY_ERRORS) ACCURACY_BATCHES=$(ACCURACY_BATCHES) ACCURACY_SEED=$(ACCURACY_SEED)

estimate_vars = ESTIMATE_CODES='$(ESTIMATE_CODES)' ESTIMATE_ISI=$(ESTIMATE_ISI) \
    ESTIMATE_MODE=$(ESTIMATE_MODE) ESTIMATE_PERIODS=$(ESTIMATE_PERIODS) \
    $(foreach code,$(ESTIMATE_CODES),ESTIMATE_POINTS_$(code)='$(ESTIMATE_POINTS_$(code))') \
    ACCURACY_ERRORS=$(ACCURACY_ERRORS) ACCURACY_BATCHES=$(ACCURACY_BATCHES) ACCURACY_SEED=$(ACCURACY_SEED)

psk8_vars = PSK8_CODES='$(PSK8_CODES)' PSK8_ISI=$(PSK8_ISI) \
    $(foreach code,$(PSK8_CODES),PSK8_POINTS_$(code)='$(PSK8_POINTS_$(code))') \
    ACCURACY_ERRORS=$(ACCURACY_ERRORS) ACCURACY_BATCHES=$(ACCURACY_BATCHES) ACCURACY_SEED=$(ACCURACY_SEED)

.PHONY: accuracy accuracy-cancel accuracy-estimate accuracy-8psk

$(ACCURACY_BUILDER): dv/model/srg_frames.c
	@mkdir -p $(ACCURACY_DIR)
	gcc -std=c99 -O2 -Wall -Wextra -o $@ $< -lm

$(ACCURACY_CLI): dv/model/srg_model_cli.c $(ACCURACY_SRCS) dv/model/srg_model.h
	@mkdir -p $(ACCURACY_DIR)
	gcc -O2 -std=c99 -Wall -Wextra -Werror -Idv/model -o $@ dv/model/srg_model_cli.c $(ACCURACY_SRCS)

# Run both models on every code and write ACCURACY_RESULTS
accuracy: $(ACCURACY_BUILDER) $(ACCURACY_CLI)
	@rm -rf $(ACCURACY_DIR)/tmp
	@{ python3 dv/accuracy/accuracy.py \
	    $(foreach code,$(ACCURACY_CODES),--case $(code) $(ACCURACY_POINTS_$(code))) \
	    --isi ftn080_m3 --outer 4 --inner 2 --max-batches $(ACCURACY_BATCHES) --carry float=release --recheck \
	    --errors $(ACCURACY_ERRORS) --seed $(ACCURACY_SEED) --jobs $(ACCURACY_JOBS) \
	    $(if $(ACCURACY_MINUTES),--minutes $(ACCURACY_MINUTES)) --make-vars "$(strip $(accuracy_vars))" \
	    --builder $(ACCURACY_BUILDER) --cli $(ACCURACY_CLI) --work $(ACCURACY_DIR) \
	    --results $(ACCURACY_RESULTS) --section release 2>&1; \
	    echo $$? > $(ACCURACY_DIR)/rc; } | tee $(ACCURACY_DIR)/accuracy.log
	@exit $$(cat $(ACCURACY_DIR)/rc)

# Run the cancellation models code by code, each into a section of its own
# in ACCURACY_RESULTS, so that one code can be rerun and the others kept. It
# shares the batch folder with the run above, so run one at a time.
cancel_run = { python3 dv/accuracy/accuracy.py --case $(1) $(CANCEL_POINTS_$(1)) \
    --isi $(CANCEL_ISI) --outer 4 --inner 2 --max-batches $(ACCURACY_BATCHES) \
    --carry float="cancellation $(1)" --carry float-noextra="cancellation $(1)" \
    --errors $(ACCURACY_ERRORS) --seed $(ACCURACY_SEED) --jobs $(ACCURACY_JOBS) \
    $(if $(ACCURACY_MINUTES),--minutes $(ACCURACY_MINUTES)) --make-vars "$(strip $(call cancel_vars,$(1)))" \
    --target accuracy-cancel --section "cancellation $(1)" \
    --title "Fixed-point accuracy with interference cancellation" \
    --builder $(ACCURACY_BUILDER) --cli $(ACCURACY_CLI) --work $(ACCURACY_DIR) \
    --results $(ACCURACY_RESULTS) 2>&1; \
    echo $$? > $(ACCURACY_DIR)/cancel_rc_$(1); } | tee $(ACCURACY_DIR)/accuracy_cancel_$(1).log;

accuracy-cancel: $(ACCURACY_BUILDER) $(ACCURACY_CLI)
	@rm -rf $(ACCURACY_DIR)/tmp $(ACCURACY_DIR)/cancel_rc_*
	@$(foreach code,$(CANCEL_CODES),$(call cancel_run,$(code)))
	@status=0; for code in $(CANCEL_CODES); do \
	    rc=$$(cat $(ACCURACY_DIR)/cancel_rc_$$code 2>/dev/null); [ "$$rc" = 0 ] || status=1; \
	done; exit $$status

# Run the tap estimation models and write their own section of
# ACCURACY_RESULTS. It shares the batch folder too, so run one at a time.
accuracy-estimate: $(ACCURACY_BUILDER) $(ACCURACY_CLI)
	@rm -rf $(ACCURACY_DIR)/tmp
	@{ python3 dv/accuracy/accuracy.py \
	    $(foreach code,$(ESTIMATE_CODES),--case $(code) $(ESTIMATE_POINTS_$(code))) \
	    --isi $(ESTIMATE_ISI) --outer 4 --inner 2 --max-batches $(ACCURACY_BATCHES) --carry float=estimation \
	    --estimate $(ESTIMATE_MODE) --periods $(ESTIMATE_PERIODS) \
	    --errors $(ACCURACY_ERRORS) --seed $(ACCURACY_SEED) --jobs $(ACCURACY_JOBS) \
	    $(if $(ACCURACY_MINUTES),--minutes $(ACCURACY_MINUTES)) --make-vars "$(strip $(estimate_vars))" \
	    --target accuracy-estimate --section estimation \
	    --title "Fixed-point accuracy with tap estimation" \
	    --builder $(ACCURACY_BUILDER) --cli $(ACCURACY_CLI) --work $(ACCURACY_DIR) \
	    --results $(ACCURACY_RESULTS) 2>&1; \
	    echo $$? > $(ACCURACY_DIR)/estimate_rc; } | tee $(ACCURACY_DIR)/accuracy_estimate.log
	@exit $$(cat $(ACCURACY_DIR)/estimate_rc)

# Run the 8PSK models and write their own section of ACCURACY_RESULTS. It
# shares the batch folder too, so run one at a time.
accuracy-8psk: $(ACCURACY_BUILDER) $(ACCURACY_CLI)
	@rm -rf $(ACCURACY_DIR)/tmp
	@{ python3 dv/accuracy/accuracy.py --psk8 \
	    $(foreach code,$(PSK8_CODES),--case $(code) $(PSK8_POINTS_$(code))) \
	    --isi $(PSK8_ISI) --outer 4 --inner 2 --max-batches $(ACCURACY_BATCHES) \
	    --errors $(ACCURACY_ERRORS) --seed $(ACCURACY_SEED) --jobs $(ACCURACY_JOBS) \
	    $(if $(ACCURACY_MINUTES),--minutes $(ACCURACY_MINUTES)) --make-vars "$(strip $(psk8_vars))" \
	    --target accuracy-8psk --section 8psk \
	    --title "Fixed-point accuracy in 8PSK" \
	    --builder $(ACCURACY_BUILDER) --cli $(ACCURACY_CLI) --work $(ACCURACY_DIR) \
	    --results $(ACCURACY_RESULTS) 2>&1; \
	    echo $$? > $(ACCURACY_DIR)/psk8_rc; } | tee $(ACCURACY_DIR)/accuracy_8psk.log
	@exit $$(cat $(ACCURACY_DIR)/psk8_rc)
