# Top-level testbench tests

TB_DIR      := build/tb
TB_FRAMES   := $(TB_DIR)/frames
TB_CASES    := dv/tests/cases
TB_BUILDER  := $(TB_DIR)/srg_frames
TB_FILES    := rtl/srg_full_sim.f dv/tb/tb.f
TB_CFILES   := $(filter-out %_cli.c,$(wildcard dv/model/srg_model_*.c)) dv/model/srg_dpi.c
TB_SEED     ?= 1

# Verilator stops at the first error by default, before the testbench prints
# its verdict. The top-level runs go on to the verdict, which counts the
# errors and failed assertions and ends a failed test with $fatal.
TB_VL_ARGS  := +verilator+error+limit+1000000

# Each Verilator build of make test compiles only the tests that run from it,
# because every test adds to the one coroutine that Verilator writes for the
# testbench. $(call tb_listed,TESTS) gives the defines that keep the others
# out. The simulator and the coverage build take every test.
tb_listed = +define+SRG_TB_LISTED_TESTS $(addprefix +define+SRG_TB_TEST_,$(1))

TB_CANCEL_TESTS := cancel_windows cancel_profiles cancel_abort cancel_early cancel_rails cancel_legacy
TB_PILOT_TESTS  := pilot_modes pilot_periods pilot_back_to_back pilot_mixed pilot_short pilot_cancel
TB_PILOT_ERR_TESTS := pilot_slots pilot_reject pilot_abort pilot_reset pilot_regs pilot_sat
TB_XCODE_TESTS  := xcode_saturated xcode_ties xcode_windows xcode_cancel xcode_pilot xcode_abort
TB_TESTS    := smoke main reject profiles abort reset short rails early flush throughput stops \
    $(TB_CANCEL_TESTS) cancel_throughput $(TB_PILOT_TESTS) pilot_throughput $(TB_PILOT_ERR_TESTS) \
    $(TB_XCODE_TESTS)

# Reduced build: the tests whose codes fit N = 2048, on sets built for ISI memory 2
TB_RED_FILES := rtl/srg_reduced_sim.f dv/tb/tb.f
TB_RED_TESTS := smoke reject profiles abort reset short rails early flush stops $(TB_CANCEL_TESTS) cancel_tap3 \
    $(TB_PILOT_TESTS) $(TB_PILOT_ERR_TESTS) $(TB_XCODE_TESTS)
TB_RED_CODES := r05_2048 c64_z32 c192_z96 c256_z64 c320_z32 c576_z96 c640_z160 c960_z192 c288_z96 c480_z160 \
    c1088_l32 c1536_z256 c1792_z224 c512_z128

# Verilator images
#
# Each image holds only the tests that run from it and is a make target of
# its own. Its runs, and their result targets in make test, name it as a
# prerequisite, so make builds it once before them and no run holds a job
# while another builds. The images are listed in TB_VL_IMAGES, longest build
# first, and make test starts them ahead of the tests.
#
# $(call tb_vl_args,TEST)
tb_vl_args = $(TB_VL_ARGS) +test=$(1) +frames=$(TB_FRAMES) +cases=$(TB_CASES) +max_cycles=$(TB_CYCLES_$(1))

# $(call tb_vl_run,TARGET,IMAGE,RUNDIR,TEST)
define tb_vl_run
test-$(1) result-$(1): $(2)

test-$(1): tb-frames
	@echo "$(1): running"
	$$(call vl_exec,$(2),$$(TB_SEED),$(3),$$(call tb_vl_args,$(4)))
endef

# TB_RANDOM_INIT=1 starts the design's registers at random values from the seed
TB_RANDOM_INIT ?= 0
TB_SIM_INIT := $(if $(filter 1,$(TB_RANDOM_INIT)),srg_top)

TESTS += $(addprefix tb-,$(TB_TESTS)) tb-smoke-vl tb-cancel-vl tb-pilot-vl tb-xcode-vl \
    $(addsuffix -reduced,$(addprefix tb-,$(TB_RED_TESTS)))

.PHONY: $(addprefix test-tb-,$(TB_TESTS)) test-tb-smoke-vl test-tb-cancel-vl test-tb-pilot-vl test-tb-xcode-vl \
    $(addsuffix -reduced,$(addprefix test-tb-,$(TB_RED_TESTS)))

$(TB_BUILDER): dv/model/srg_frames.c
	@mkdir -p $(TB_DIR)
	gcc -std=c99 -O2 -Wall -Wextra -o $@ $< -lm

$(TB_FRAMES)/bad_codes.lst: $(wildcard $(TB_CASES)/bad_*.code)
	@mkdir -p $(TB_FRAMES)
	@for f in $^; do basename $$f .code; done > $@

# Frame sets, seeds fixed here
#
# A set whose code fits the reduced build is also made for ISI memory 2, with
# the matching taps and the suffix _m2.
#
# $(call tb_set_one,NAME,CODE,ISI,EBN0,SEED,FRAMES,OPTIONS,MEM)
define tb_set_one
TB_SETS += $(TB_FRAMES)/$(1).sigma
$(TB_FRAMES)/$(1).sigma: $(TB_BUILDER) $(TB_CASES)/$(2).code $(TB_CASES)/$(2).gen $(TB_CASES)/$(3).isi dv/tb/tests.mk
	@mkdir -p $(TB_FRAMES)
	$(TB_BUILDER) --code $(TB_CASES)/$(2).code --gen $(TB_CASES)/$(2).gen --isi $(TB_CASES)/$(3).isi \
	    --ebn0 $(4) --seed $(5) --frames $(6) --mem $(8) --out $(TB_FRAMES)/$(1) $(7)
endef

# $(call tb_set,NAME,CODE,ISI,EBN0,SEED,FRAMES,OPTIONS)
tb_set = $(eval $(call tb_set_one,$(1),$(2),$(3),$(4),$(5),$(6),$(7),3)) \
    $(if $(filter $(2),$(TB_RED_CODES)),$(eval $(call tb_set_one,$(1)_m2,$(2),$(subst _m3,_m2,$(3)),$(4),$(5),$(6),$(7),2)))

TB_SHORT_CODES := c64_z32 c192_z96 c256_z64 c320_z32 c576_z96 c640_z160 c960_z192 c288_z96 c480_z160

$(call tb_set,smoke,c256_z64,ftn080_m3,4,101,1)
$(call tb_set,main_t10240,t10240,ftn080_m3,3.3,102,3)
$(call tb_set,main_r05_8192,r05_8192,ftn070_m3,3.5,103,3)
$(call tb_set,reject_good,c640_z160,ftn080_m3,4,104,6)
$(call tb_set,prof_c320_z32,c320_z32,ftn080_m3,4,105,3)
$(call tb_set,prof_c576_z96,c576_z96,ftn070_m3,4,106,5)
$(call tb_set,prof_c960_z192,c960_z192,ftn060_m3,4,107,3)
$(call tb_set,abort,r05_2048,ftn070_m3,0,108,13)
$(call tb_set,reset,c256_z64,ftn080_m3,4,109,5)
$(foreach c,$(TB_SHORT_CODES),$(call tb_set,short_$(c),$(c),ftn080_m3,4,110,2))
$(call tb_set,rails_r05_2048,r05_2048,ftn080_m3,3,111,2,--rails)
$(call tb_set,rails_c640_z160,c640_z160,ftn060_m3,3,112,2,--rails)
$(call tb_set,early_noisy,r05_2048,ftn080_m3,1,113,1)
$(call tb_set,early_clean,r05_2048,ftn080_m3,1,114,1,--clean)
$(call tb_set,flush,c256_z64,ftn080_m3,4,115,5)
$(call tb_set,tput,t10240,ftn070_m3,1,116,5)

# Frames that stop at LDPC iterations 3 and 4, and with one iteration a pass,
# one set a build
#
# The seeds were chosen by dv/tests/cases/find_stops.py, which decodes the
# builder's frames with the model's command line. A set keeps its seed while
# its frame stops where the test needs it, which make test-picks checks, and
# otherwise takes the frame that the commands in dv/tests/cases/README.rst
# find. The ISI taps differ between the builds, so the same seed stops
# elsewhere and each build has its own. The test names the frame of each set
# and checks the model's stop.
#
# $(call tb_set_mem,NAME,CODE,ISI,EBN0,SEED,FRAMES,MEM)
tb_set_mem = $(eval $(call tb_set_one,$(1)$(if $(filter 2,$(7)),_m2),$(2),$(3),$(4),$(5),$(6),,$(7)))

$(call tb_set_mem,stop_i3_p1,r05_2048,ftn080_m3,2.5,8,3,3)
$(call tb_set_mem,stop_i4_p1,r05_2048,ftn080_m3,2.5,2,1,3)
$(call tb_set_mem,stop_i3_p2,r05_2048,ftn080_m3,2.5,1,1,3)
$(call tb_set_mem,stop_i4_p2,r05_2048,ftn080_m3,2.5,16,1,3)
$(call tb_set_mem,stop_i4_mid,r05_2048,ftn080_m3,1.5,6,1,3)
$(call tb_set_mem,stop_i1_p2,r05_2048,ftn080_m3,3.5,2,1,3)
$(call tb_set_mem,stop_i1_p4,r05_2048,ftn080_m3,3.5,1,1,3)
$(call tb_set_mem,stop_i3_p1,r05_2048,ftn080_m2,2.5,11,2,2)
$(call tb_set_mem,stop_i4_p1,r05_2048,ftn080_m2,2.5,2,1,2)
$(call tb_set_mem,stop_i3_p2,r05_2048,ftn080_m2,2.5,1,1,2)
$(call tb_set_mem,stop_i4_p2,r05_2048,ftn080_m2,2.5,19,3,2)
$(call tb_set_mem,stop_i4_mid,r05_2048,ftn080_m2,1.5,5,3,2)
$(call tb_set_mem,stop_i1_p2,r05_2048,ftn080_m2,3.5,2,1,2)
$(call tb_set_mem,stop_i1_p4,r05_2048,ftn080_m2,3.5,1,1,2)

# Cancellation sets
#
# xtaps_m3 and xtaps_m2 are hand-made tap sets with strong extra taps in I
# and Q. The noise levels are low enough that the model runs every frame for
# at least three outer passes, which the tests check. The window sets cover
# one and two windows, three windows an engine, odd counts and partial last
# windows.
$(call tb_set,xwin_c256_z64,c256_z64,xtaps_m3,3,301,2)
$(call tb_set,xwin_c320_z32,c320_z32,xtaps_m3,2,302,2)
$(call tb_set,xwin_c480_z160,c480_z160,xtaps_m3,5,303,2)
$(call tb_set,xwin_c576_z96,c576_z96,xtaps_m3,3,304,2)
$(call tb_set,xwin_c960_z192,c960_z192,xtaps_m3,4,305,2)
$(call tb_set,xwin_c1088_l32,c1088_l32,xtaps_m3,6,306,2)
$(call tb_set,xwin_c1536_z256,c1536_z256,xtaps_m3,5,307,2)
$(call tb_set,xwin_c1792_z224,c1792_z224,xtaps_m3,4,308,2)
$(call tb_set,xwin_r05_2048,r05_2048,xtaps_m3,4,309,2)
$(call tb_set,xprof_c576_z96,c576_z96,xtaps_m3,3,311,3)
$(call tb_set,xprof_c960_z192,c960_z192,xtaps_m3,3,312,3)
$(call tb_set,xprof_r05_2048,r05_2048,xtaps_m3,3,313,4)
$(call tb_set,xabort_r05_2048,r05_2048,xtaps_m3,0,314,6)
$(call tb_set,xabort_c1536_z256,c1536_z256,xtaps_m3,0,315,2)
$(call tb_set,xearly_noisy,r05_2048,xtaps_m3,0,316,1)
$(call tb_set,xearly_mid,r05_2048,xtaps_m3,4,317,4)
$(call tb_set,xrails_r05_2048,r05_2048,xtaps_m3,3,318,2,--rails)
$(call tb_set,xrails_c640_z160,c640_z160,xtaps_m3,3,319,2,--rails)
$(call tb_set,xlegacy_r05_2048,r05_2048,xtaps_m3,4,320,2)
$(call tb_set,xlegacy_c1536_z256,c1536_z256,xtaps_m3,6,321,1)
$(call tb_set,xtput,t10240,ftn050_m3,1,322,4)

# Reduced build only: frames of taps 0 to 2 and the extra taps, with tap 3
# set in the profile's ISI_TAPS_HI, which that build ignores
$(eval $(call tb_set_one,xtap3_r05_2048_m2,r05_2048,xtaps_tap3_m2,4,331,2,,2))
$(eval $(call tb_set_one,xtap3_c1792_z224_m2,c1792_z224,xtaps_tap3_m2,4,332,1,,2))

# Tap estimation sets
#
# --preamble M puts the P = 8 + 16 M pilot samples ahead of the data, on the
# default pilot sequence unless --seq names another. pmode and pmode_plain
# share a channel with strong extra taps, pper and pmix one with a carrier
# phase, so the estimate has Q components. prails drives the samples to the
# rails, which limits the estimate. pcancel runs on the tau 0.5 set, whose
# extra taps the mode 3 test estimates and cancels, at a noise level that
# keeps the model at three or more outer passes, which the test checks.
$(call tb_set,pmode,r05_2048,xtaps_m3,4,401,4,--preamble 2)
$(call tb_set,pmode_plain,r05_2048,xtaps_m3,4,402,2)
$(call tb_set,prails,r05_2048,ftn080_m3,3,403,2,--rails --preamble 2)
$(foreach m,1 2 4 8,$(call tb_set,pper_m$(m),c576_z96,ftn080_rot_m3,4,41$(m),3,--preamble $(m)))
$(call tb_set,pb2b,c256_z64,ftn070_m3,4,420,6,--preamble 4)
$(call tb_set,pmix_c960_z192_p0,c960_z192,ftn080_rot_m3,4,425,3)
$(foreach m,1 4 8,$(call tb_set,pmix_c960_z192_p$(m),c960_z192,ftn080_rot_m3,4,42$(m),3,--preamble $(m)))
$(call tb_set,pmix_c320_z32_p4,c320_z32,ftn080_rot_m3,4,429,2,--preamble 4)
$(call tb_set,pseq_c960_z192_p4,c960_z192,ftn080_rot_m3,4,430,2,--preamble 4 --seq 0123ABCD)
$(call tb_set,pshort_p1,c64_z32,ftn080_m3,4,431,4,--preamble 1)
$(call tb_set,pshort_p8,c64_z32,ftn080_m3,4,432,4,--preamble 8)
$(call tb_set,pcancel_r05_2048,r05_2048,ftn050_m3,3,441,3,--preamble 8)
$(call tb_set,pcancel_c1536_z256,c1536_z256,ftn050_m3,3,442,2,--preamble 2)
$(call tb_set,ptput,t10240,ftn070_m3,1,450,5,--preamble 8)

# Sets of the estimation error tests
#
# perr_rot_pM run on the tap set with a carrier phase and M pilot periods,
# perr_x_p8 through strong extra taps, and perr_plain without a preamble on
# taps that differ from both. perr_seq uses a pilot sequence without perfect
# periodic autocorrelation, and the rails sets saturate every estimate.
$(call tb_set,perr_rot_p1,c256_z64,ftn080_rot_m3,4,501,4,--preamble 1)
$(call tb_set,perr_rot_p2,c256_z64,ftn080_rot_m3,4,502,16,--preamble 2)
$(call tb_set,perr_rot_p4,c256_z64,ftn080_rot_m3,4,503,8,--preamble 4)
$(call tb_set,perr_rot_p8,c256_z64,ftn080_rot_m3,4,504,8,--preamble 8)
$(call tb_set,perr_x_p8,c256_z64,xtaps_m3,4,505,4,--preamble 8)
$(call tb_set,perr_plain,c256_z64,ftn070_m3,4,506,8)
$(call tb_set,perr_seq,c256_z64,ftn080_rot_m3,4,507,3,--preamble 4 --seq 0123ABCD)
$(call tb_set,perr_rails_p2,c256_z64,ftn080_m3,3,508,2,--rails --preamble 2)
$(call tb_set,perr_rails_p8,c640_z160,ftn080_m3,3,509,2,--rails --preamble 8)

# Exchange code sets
#
# Each set was picked on both builds with dv/tests/cases/find_xcode.py, which
# builds the frames and decodes them with the model's command line, for the
# behaviour named above it (dv/tests/cases/README.rst gives the searches). The
# tests check that behaviour again in the model's counts of its exchange
# writes or in its status, so a set that loses it fails.
#
# Frames at 6 dB decoded at one LDPC iteration a pass: the equalizer writes
# +/-31 in every frame, and the frames that need a second pass make the
# decoder write +/-31 with both signs.
$(call tb_set,xcode_sat_high,r05_2048,ftn080_m3,6,601,4)
# Samples at the rails, decoded at noise scale 255 for at least two passes:
# the equalizer writes +/-31 in every frame, the decoder in the c640_z160 set.
$(call tb_set,xcode_rails_r05_2048,r05_2048,ftn080_m3,3,611,2,--rails)
$(call tb_set,xcode_rails_c640_z160,c640_z160,ftn060_m3,3,612,2,--rails)
# Two or more passes at one iteration, with values on every tie of both tables
$(call tb_set,xcode_ties,r05_2048,ftn070_m3,3,621,2)
# One window, two full windows, two windows with a partial last one and four
# windows an engine, every frame running three or more passes, and an
# r05_2048 frame that converges after them
$(call tb_set,xcode_win_c256_z64,c256_z64,ftn080_m3,3,701,2)
$(call tb_set,xcode_win_c512_z128,c512_z128,ftn080_m3,3,702,2)
$(call tb_set,xcode_win_c480_z160,c480_z160,ftn080_m3,3,703,2)
$(call tb_set,xcode_win_r05_2048,r05_2048,ftn080_m3,2.5,733,2)
# Strong extra taps over one window, two full windows, and four and three
# windows an engine, every frame running four or more passes, so passes 2 to
# 4 cancel with soft symbols from codes
$(call tb_set,xcode_cancel_c256_z64,c256_z64,xtaps_m3,4,761,2)
$(call tb_set,xcode_cancel_c512_z128,c512_z128,xtaps_m3,4,762,2)
$(call tb_set,xcode_cancel_r05_2048,r05_2048,xtaps_m3,4,741,2)
$(call tb_set,xcode_cancel_c1536_z256,c1536_z256,xtaps_m3,4,751,2)
# Preambles on the tau 0.5 set, decoded in mode 3 without profile extra taps
# for four or more passes
$(call tb_set,xcode_pilot_r05_2048,r05_2048,ftn050_m3,3,641,2,--preamble 8)
$(call tb_set,xcode_pilot_c512_z128,c512_z128,ftn050_m3,3,642,2,--preamble 2)
# Frames at 0 dB that run all eight passes of 8 by 4, so they are in flight at the aborts
$(call tb_set,xcode_abort_r05_2048,r05_2048,ftn070_m3,0,631,5)
$(call tb_set,xcode_abort_c512_z128,c512_z128,xtaps_m3,0,632,4)

# Random regression sets: every code of the reduced build at five noise levels
TB_RANDOM_CODES := r05_2048 c1536_z256 c1792_z224 c1088_l32 c960_z192 c640_z160 c576_z96 c480_z160 c320_z32 \
    c288_z96 c256_z64 c192_z96 c64_z32

$(foreach c,$(TB_RANDOM_CODES),\
    $(call tb_set,rnd_$(c)_clean,$(c),ftn080_m3,10,201,4,--clean) \
    $(call tb_set,rnd_$(c)_high,$(c),ftn080_m3,7,202,4) \
    $(call tb_set,rnd_$(c)_mid,$(c),ftn080_m3,5,203,4) \
    $(call tb_set,rnd_$(c)_low,$(c),ftn080_m3,3.5,204,4) \
    $(call tb_set,rnd_$(c)_fail,$(c),ftn080_m3,-1,205,4))

# The same with a preamble of eight periods, which the random test cuts to
# the period count of the frame's profile
$(foreach c,$(TB_RANDOM_CODES),\
    $(call tb_set,rndp_$(c)_clean,$(c),ftn080_m3,10,211,4,--clean --preamble 8) \
    $(call tb_set,rndp_$(c)_high,$(c),ftn080_m3,7,212,4,--preamble 8) \
    $(call tb_set,rndp_$(c)_mid,$(c),ftn080_m3,5,213,4,--preamble 8) \
    $(call tb_set,rndp_$(c)_low,$(c),ftn080_m3,3.5,214,4,--preamble 8) \
    $(call tb_set,rndp_$(c)_fail,$(c),ftn080_m3,-1,215,4,--preamble 8))

# 8PSK tests
#
# The sets are built with --8psk, so a frame carries ceil(N/3) symbols with
# its pad bits sent as zeros. The tap sets ftn080_psk8 and xtaps_psk8 give
# the extra taps and tap L that the 8PSK mode cancels, and _m3 becomes _m2
# on the reduced build, as for the other sets. c416_z32 fits that build too.
TB_RED_CODES += c416_z32

# Frame shapes: one and two windows, a last window of 11 symbols, every
# count of samples in the last slot word (S mod 16 of 0, 6 and 11) and so
# every N mod 3, and the largest N
TB_PSK8_SHAPE_CODES := c288_z96 c256_z64 c416_z32 c512_z128 c576_z96 c640_z160 c1536_z256 c1792_z224 r05_2048
$(foreach c,$(TB_PSK8_SHAPE_CODES),$(call tb_set,psh_$(c),$(c),ftn080_psk8_m3,6.5,801,2,--8psk))
$(call tb_set,psh_c4640_z160,c4640_z160,ftn080_psk8_m3,6.5,802,2,--8psk)
$(call tb_set,psh_n16384,n16384,ftn080_psk8_m3,7,803,1,--8psk)

# Samples at the rails, decoded at noise scale 255
$(call tb_set,prails8_r05_2048,r05_2048,ftn080_psk8_m3,6,811,2,--8psk --rails)
$(call tb_set,prails8_c416_z32,c416_z32,ftn080_psk8_m3,6,812,2,--8psk --rails)

# Cancellation on the hand-made set with strong extra taps and on ftn080_psk8,
# at noise levels where the model runs every frame for three or more passes
$(call tb_set,pcan_r05_2048,r05_2048,xtaps_psk8_m3,6,821,2,--8psk)
$(call tb_set,pcan_c416_z32,c416_z32,xtaps_psk8_m3,8,822,2,--8psk)
$(call tb_set,pcan_ftn_r05_2048,r05_2048,ftn080_psk8_m3,4,823,2,--8psk)

# QPSK preambles ahead of 8PSK data, on the channel of xtaps_psk8
$(call tb_set,ppil_r05_2048,r05_2048,xtaps_psk8_m3,6,831,4,--8psk --preamble 2)
$(call tb_set,ppil_c416_z32,c416_z32,xtaps_psk8_m3,8,832,3,--8psk --preamble 8)
$(call tb_set,ppil_c256_z64,c256_z64,xtaps_psk8_m3,8,833,3,--8psk --preamble 1)

# Throughput case: frames at 2 dB, which the model never stops early at 4 by 2
$(call tb_set,ptput8,t10240,ftn080_psk8_m3,2,841,8,--8psk)

TB_PSK8_TESTS     := psk8_shapes psk8_rails psk8_cancel psk8_pilot psk8_n16384 psk8_throughput
TB_PSK8_RED_TESTS := psk8_shapes psk8_rails psk8_cancel psk8_pilot

# Watchdog limits of about four times the longest run on either build
TB_CYCLES_psk8_shapes     := 240000
TB_CYCLES_psk8_rails      := 180000
TB_CYCLES_psk8_cancel     := 240000
TB_CYCLES_psk8_pilot      := 420000
TB_CYCLES_psk8_n16384     := 140000
TB_CYCLES_psk8_throughput := 850000

TB_TESTS     += $(TB_PSK8_TESTS)
TB_RED_TESTS += $(TB_PSK8_RED_TESTS)
TESTS        += $(addprefix tb-,$(TB_PSK8_TESTS)) $(addsuffix -reduced,$(addprefix tb-,$(TB_PSK8_RED_TESTS))) \
    tb-psk8-vl tb-psk8-rails-vl

.PHONY: $(addprefix test-tb-,$(TB_PSK8_TESTS)) $(addsuffix -reduced,$(addprefix test-tb-,$(TB_PSK8_RED_TESTS))) \
    test-tb-psk8-vl test-tb-psk8-rails-vl

# Verilator image of the 8PSK tests
TB_PSK8_VL_TESTS := psk8_shapes psk8_rails psk8_cancel
TB_PSK8_VL_FILES := $(TB_FILES) $(call tb_listed,$(TB_PSK8_VL_TESTS))
TB_PSK8_VL_DIR   := $(TB_DIR)/vl_psk8
TB_PSK8_VL_IMAGE := $(call vl_image,$(TB_PSK8_VL_FILES),$(TB_CFILES),tb,$(TB_PSK8_VL_DIR))

$(eval $(call tb_vl_run,tb-psk8-vl,$(TB_PSK8_VL_IMAGE),$(TB_PSK8_VL_DIR)/psk8_shapes,psk8_shapes))
$(eval $(call tb_vl_run,tb-psk8-rails-vl,$(TB_PSK8_VL_IMAGE),$(TB_PSK8_VL_DIR)/psk8_rails,psk8_rails))

tb-frames: $(TB_SETS) $(TB_FRAMES)/bad_codes.lst

# One simulator run a test, with a watchdog limit of about four times the
# cycles that the test takes on the full or reduced build
TB_CYCLES_smoke      := 20000
TB_CYCLES_main       := 300000
TB_CYCLES_reject     := 60000
TB_CYCLES_profiles   := 100000
TB_CYCLES_abort      := 1000000
TB_CYCLES_reset      := 30000
TB_CYCLES_short      := 100000
TB_CYCLES_rails      := 80000
TB_CYCLES_early      := 200000
TB_CYCLES_flush      := 40000
TB_CYCLES_throughput := 450000
TB_CYCLES_stops      := 210000
TB_CYCLES_cancel_windows    := 270000
TB_CYCLES_cancel_profiles   := 400000
TB_CYCLES_cancel_abort      := 200000
TB_CYCLES_cancel_early      := 270000
TB_CYCLES_cancel_rails      := 110000
TB_CYCLES_cancel_legacy     := 110000
TB_CYCLES_cancel_tap3       := 230000
TB_CYCLES_cancel_throughput := 370000
TB_CYCLES_pilot_modes        := 750000
TB_CYCLES_pilot_periods      := 100000
TB_CYCLES_pilot_back_to_back := 12000
TB_CYCLES_pilot_mixed        := 300000
TB_CYCLES_pilot_short        := 50000
TB_CYCLES_pilot_cancel       := 250000
TB_CYCLES_pilot_throughput   := 450000
TB_CYCLES_pilot_slots        := 55000
TB_CYCLES_pilot_reject       := 20000
TB_CYCLES_pilot_abort        := 60000
TB_CYCLES_pilot_reset        := 25000
TB_CYCLES_pilot_regs         := 32000
TB_CYCLES_pilot_sat          := 20000
TB_CYCLES_xcode_saturated    := 160000
TB_CYCLES_xcode_ties         := 60000
TB_CYCLES_xcode_windows      := 130000
TB_CYCLES_xcode_cancel       := 180000
TB_CYCLES_xcode_pilot        := 160000
TB_CYCLES_xcode_abort        := 170000

# The release 1.0 sequence runs from a random start state on a seed of its own
TB_SEED_cancel_legacy := 21

define tb_test
test-tb-$(1): tb-frames
	@echo "tb-$(1): running"
	$$(call sim_run,$(TB_FILES),$(TB_CFILES),tb,$(or $(TB_SEED_$(1)),$(TB_SEED)),$(TB_DIR)/$(1),+test=$(1) \
	    +frames=$(TB_FRAMES) +cases=$(TB_CASES) +max_cycles=$(TB_CYCLES_$(1)))
endef

$(foreach t,$(TB_TESTS),$(eval $(call tb_test,$(t))))

$(addprefix test-tb-,$(TB_TESTS)): SIM_RANDOM_INIT = $(TB_SIM_INIT)

define tb_red_test
test-tb-$(1)-reduced: tb-frames
	@echo "tb-$(1)-reduced: running"
	$$(call sim_run,$(TB_RED_FILES),$(TB_CFILES),tb,$(or $(TB_SEED_$(1)),$(TB_SEED)),$(TB_DIR)/$(1)_reduced,+test=$(1) \
	    +frames=$(TB_FRAMES) +cases=$(TB_CASES) +max_cycles=$(TB_CYCLES_$(1)))
endef

$(foreach t,$(TB_RED_TESTS),$(eval $(call tb_red_test,$(t))))

$(addsuffix -reduced,$(addprefix test-tb-,$(TB_RED_TESTS))): SIM_RANDOM_INIT = $(TB_SIM_INIT)

# Start the release 1.0 sequence from random register values in both builds
test-tb-cancel_legacy test-tb-cancel_legacy-reduced: SIM_RANDOM_INIT = srg_top

# Random regression on fixed seeds, and its Verilator variant on the reduced
# build. The watchdog limit is about four times the longest run seen over
# seeds 1 to 30 on both builds (312,000 cycles).
TB_RANDOM_SEEDS     := 11 12 13
TB_RANDOM_RED_SEEDS := 11
TB_RANDOM_FRAMES    := 60
TB_CYCLES_random    := 1200000

TB_RANDOM_TESTS := $(addprefix tb-random-,$(TB_RANDOM_SEEDS)) $(addprefix tb-random-reduced-,$(TB_RANDOM_RED_SEEDS))
TESTS += $(TB_RANDOM_TESTS) tb-random-reduced-vl

.PHONY: $(addprefix test-,$(TB_RANDOM_TESTS)) test-tb-random-reduced-vl

tb_random_args = +test=random +frames=$(TB_FRAMES) +cases=$(TB_CASES) +max_cycles=$(TB_CYCLES_random) \
    +random_frames=$(TB_RANDOM_FRAMES)

# $(call tb_random_test,NAME,FILES,SEED)
define tb_random_test
test-tb-random-$(1): tb-frames
	@echo "tb-random-$(1): running"
	$$(call sim_run,$(2),$(TB_CFILES),tb,$(3),$(TB_DIR)/random_$(1),$$(tb_random_args))
endef

$(foreach s,$(TB_RANDOM_SEEDS),$(eval $(call tb_random_test,$(s),$(TB_FILES),$(s))))
$(foreach s,$(TB_RANDOM_RED_SEEDS),$(eval $(call tb_random_test,reduced-$(s),$(TB_RED_FILES),$(s))))

$(addprefix test-,$(TB_RANDOM_TESTS)): SIM_RANDOM_INIT = $(TB_SIM_INIT)

TB_RANDOM_VL_DIR   := $(TB_DIR)/vl_random_reduced
TB_RANDOM_VL_IMAGE := $(call vl_image,$(TB_RED_FILES) $(call tb_listed,random),$(TB_CFILES),tb,$(TB_RANDOM_VL_DIR))

test-tb-random-reduced-vl result-tb-random-reduced-vl: $(TB_RANDOM_VL_IMAGE)

test-tb-random-reduced-vl: tb-frames
	@echo "tb-random-reduced-vl: running"
	$(call vl_exec,$(TB_RANDOM_VL_IMAGE),11,$(TB_RANDOM_VL_DIR)/random,$(tb_random_args) $(TB_VL_ARGS))

# Four runs of the full build in one image
TB_VL_TESTS := smoke cancel_windows pilot_mixed xcode_saturated
TB_VL_FILES := $(TB_FILES) $(call tb_listed,$(TB_VL_TESTS))
TB_VL_DIR   := $(TB_DIR)/vl
TB_VL_IMAGE := $(call vl_image,$(TB_VL_FILES),$(TB_CFILES),tb,$(TB_VL_DIR))

$(eval $(call tb_vl_run,tb-smoke-vl,$(TB_VL_IMAGE),$(TB_VL_DIR)/smoke,smoke))
$(eval $(call tb_vl_run,tb-cancel-vl,$(TB_VL_IMAGE),$(TB_VL_DIR)/cancel_windows,cancel_windows))
$(eval $(call tb_vl_run,tb-pilot-vl,$(TB_VL_IMAGE),$(TB_VL_DIR)/pilot_mixed,pilot_mixed))

# The saturated exchange values reach the top levels of the coders
$(eval $(call tb_vl_run,tb-xcode-vl,$(TB_VL_IMAGE),$(TB_VL_DIR)/xcode_saturated,xcode_saturated))

.PHONY: tb-frames

# Make the frame builder and the frames once, before the tests run in parallel
TEST_PREP += tb-frames

# 8PSK in mixed traffic
#
# These tests run QPSK and 8PSK frames side by side, on both builds. Sets
# named mix8 are 8PSK frames (--8psk), on the 8PSK tap set or, with a tap
# set named after the prefix, on another channel. Sets named mixq are QPSK.
# The noisy sets never converge at 8 by 4 iterations in the model and the
# clean ones converge on their first pass, which the tests check.
TB_PSK8_MIX_TESTS := psk8_mix_profiles psk8_mix_switch psk8_mix_early psk8_mix_abort psk8_mix_reset \
    psk8_mix_abort_step psk8_abort_sweep
TB_TESTS     += $(TB_PSK8_MIX_TESTS)
TB_RED_TESTS += $(TB_PSK8_MIX_TESTS)

TESTS += $(addprefix tb-,$(TB_PSK8_MIX_TESTS)) $(addsuffix -reduced,$(addprefix tb-,$(TB_PSK8_MIX_TESTS)))

.PHONY: $(addprefix test-tb-,$(TB_PSK8_MIX_TESTS)) $(addsuffix -reduced,$(addprefix test-tb-,$(TB_PSK8_MIX_TESTS)))

$(call tb_set,mix8_r05_2048,r05_2048,ftn080_psk8_m3,5,801,4,--8psk)
$(call tb_set,mix8_c576_z96,c576_z96,ftn080_psk8_m3,5,802,3,--8psk)
$(call tb_set,mix8_c640_z160,c640_z160,ftn080_psk8_m3,8,803,2,--8psk)
$(call tb_set,mix8rot_c576_z96,c576_z96,ftn080_rot_m3,7,804,3,--8psk)
$(call tb_set,mix8q_r05_2048,r05_2048,ftn080_m3,6,805,2,--8psk)
$(call tb_set,mixq_c576_z96,c576_z96,ftn070_m3,4,806,3)
$(call tb_set,mixq_r05_2048,r05_2048,ftn080_m3,3.5,807,3)
$(call tb_set,mixq8_r05_2048,r05_2048,ftn080_psk8_m3,4,808,2)
$(call tb_set,mix8_noisy_r05_2048,r05_2048,ftn080_psk8_m3,0,811,4,--8psk)
$(call tb_set,mix8_noisy_c576_z96,c576_z96,ftn080_psk8_m3,0,812,2,--8psk)
$(call tb_set,mix8_noisy_c1536_z256,c1536_z256,ftn080_psk8_m3,0,813,2,--8psk)
$(call tb_set,mix8_noisy_c480_z160,c480_z160,ftn080_psk8_m3,0,814,2,--8psk)
$(call tb_set,mixq_noisy_c480_z160,c480_z160,ftn080_m3,0,820,2)
$(call tb_set,mixq_noisy_c256_z64,c256_z64,ftn080_m3,0,815,2)
$(call tb_set,mix8_clean_r05_2048,r05_2048,ftn080_psk8_m3,10,816,2,--8psk --clean)
$(call tb_set,mixq_clean_r05_2048,r05_2048,ftn080_m3,10,817,2,--clean)
$(call tb_set,mixq_c64_z32,c64_z32,ftn080_m3,4,818,4)
$(call tb_set,mix8_c64_z32,c64_z32,ftn080_psk8_m3,8,819,2,--8psk)

# The sets above come after the rule of tb-frames, so they are added to it here
tb-frames: $(TB_SETS)

# Watchdog limits of about four times the cycles of the longer build
TB_CYCLES_psk8_mix_profiles := 230000
TB_CYCLES_psk8_mix_switch   := 40000
TB_CYCLES_psk8_mix_early    := 350000
TB_CYCLES_psk8_mix_abort    := 80000
TB_CYCLES_psk8_mix_reset    := 85000
TB_CYCLES_psk8_mix_abort_step := 40000
TB_CYCLES_psk8_abort_sweep  := 200000

$(foreach t,$(TB_PSK8_MIX_TESTS),$(eval $(call tb_test,$(t))))
$(foreach t,$(TB_PSK8_MIX_TESTS),$(eval $(call tb_red_test,$(t))))

$(addprefix test-tb-,$(TB_PSK8_MIX_TESTS)) $(addsuffix -reduced,$(addprefix test-tb-,$(TB_PSK8_MIX_TESTS))): \
    SIM_RANDOM_INIT = $(TB_SIM_INIT)

# The random regression with 8PSK profiles and frames, on seeds of its own so
# that the QPSK seeds above keep their draws. The rnd8 sets mirror the rnd
# sets with 8PSK noise levels, and rnd8p adds a preamble of eight periods.
TB_RANDOM_PSK8_SEEDS     := 21 22
TB_RANDOM_PSK8_RED_SEEDS := 21
TB_CYCLES_random-psk8    := $(TB_CYCLES_random)

$(foreach c,$(TB_RANDOM_CODES),\
    $(call tb_set,rnd8_$(c)_clean,$(c),ftn080_psk8_m3,14,221,4,--8psk --clean) \
    $(call tb_set,rnd8_$(c)_high,$(c),ftn080_psk8_m3,10,222,4,--8psk) \
    $(call tb_set,rnd8_$(c)_mid,$(c),ftn080_psk8_m3,7,223,4,--8psk) \
    $(call tb_set,rnd8_$(c)_low,$(c),ftn080_psk8_m3,5,224,4,--8psk) \
    $(call tb_set,rnd8_$(c)_fail,$(c),ftn080_psk8_m3,0,225,4,--8psk))
$(foreach c,$(TB_RANDOM_CODES),\
    $(call tb_set,rnd8p_$(c)_clean,$(c),ftn080_psk8_m3,14,231,4,--8psk --clean --preamble 8) \
    $(call tb_set,rnd8p_$(c)_high,$(c),ftn080_psk8_m3,10,232,4,--8psk --preamble 8) \
    $(call tb_set,rnd8p_$(c)_mid,$(c),ftn080_psk8_m3,7,233,4,--8psk --preamble 8) \
    $(call tb_set,rnd8p_$(c)_low,$(c),ftn080_psk8_m3,5,234,4,--8psk --preamble 8) \
    $(call tb_set,rnd8p_$(c)_fail,$(c),ftn080_psk8_m3,0,235,4,--8psk --preamble 8))

tb-frames: $(TB_SETS)

TB_RANDOM_PSK8_RUNS := $(addprefix tb-random-psk8-,$(TB_RANDOM_PSK8_SEEDS)) \
    $(addprefix tb-random-psk8-reduced-,$(TB_RANDOM_PSK8_RED_SEEDS))
TESTS += $(TB_RANDOM_PSK8_RUNS)

.PHONY: $(addprefix test-,$(TB_RANDOM_PSK8_RUNS))

$(foreach s,$(TB_RANDOM_PSK8_SEEDS),$(eval $(call tb_random_test,psk8-$(s),$(TB_FILES),$(s))))
$(foreach s,$(TB_RANDOM_PSK8_RED_SEEDS),$(eval $(call tb_random_test,psk8-reduced-$(s),$(TB_RED_FILES),$(s))))

$(addprefix test-,$(TB_RANDOM_PSK8_RUNS)): SIM_RANDOM_INIT = $(TB_SIM_INIT)
$(addprefix test-,$(TB_RANDOM_PSK8_RUNS)): tb_random_args += +random_psk8=1

# One Verilator image of four of these tests
TB_PSK8_MIX_VL_TESTS := psk8_mix_switch psk8_mix_abort psk8_mix_reset psk8_abort_sweep
TB_PSK8_MIX_VL_DIR   := $(TB_DIR)/vl_psk8_mix
TB_PSK8_MIX_VL_IMAGE := $(call vl_image,$(TB_FILES) $(call tb_listed,$(TB_PSK8_MIX_VL_TESTS)),$(TB_CFILES),tb,$(TB_PSK8_MIX_VL_DIR))
TB_PSK8_MIX_VL_RUNS  := $(addprefix tb-,$(addsuffix -vl,$(subst _,-,$(TB_PSK8_MIX_VL_TESTS))))
TESTS += $(TB_PSK8_MIX_VL_RUNS)

.PHONY: $(addprefix test-,$(TB_PSK8_MIX_VL_RUNS))

$(foreach t,$(TB_PSK8_MIX_VL_TESTS),$(eval $(call tb_vl_run,tb-$(subst _,-,$(t))-vl,$(TB_PSK8_MIX_VL_IMAGE),$(TB_PSK8_MIX_VL_DIR)/$(t),$(t))))

# Start the longest builds first
TB_VL_IMAGES := $(TB_VL_IMAGE) $(TB_PSK8_MIX_VL_IMAGE) $(TB_PSK8_VL_IMAGE) $(TB_RANDOM_VL_IMAGE)
TEST_IMAGES  += $(TB_VL_IMAGES)

# Start state and measurement runs
#
# test-tb-start-state runs the early and throughput tests from an x start and
# from three random starts. Both tests drive fixed traffic, so the runs see
# the same stimulus whatever the seed. Every equalizer and decoder pass must
# take the same number of cycles in every run, and every frame must leave
# with the same result. Each run also checks its outputs against the model.
TB_START_TESTS := early throughput
TB_START_RUNS  := x 2 3 4
TB_START_DIR   := $(TB_DIR)/start_state

TESTS += tb-start-state

.PHONY: test-tb-start-state

define tb_start_run
$(TB_START_DIR)/$(1)_$(2).log: tb-frames
	@mkdir -p $(TB_START_DIR)
	@echo "tb-start-state: $(1) from $(if $(filter x,$(2)),an x start,a random start, seed $(2))"
	-{ $$(call sim_run,$(TB_FILES),$(TB_CFILES),tb,$(if $(filter x,$(2)),$(TB_SEED),$(2)),$(TB_START_DIR)/$(1)_$(2),+test=$(1) \
	    +frames=$(TB_FRAMES) +cases=$(TB_CASES) +max_cycles=$(TB_CYCLES_$(1))); } > $$@ 2>&1

$(TB_START_DIR)/$(1)_$(2).log: SIM_RANDOM_INIT = $(if $(filter x,$(2)),,srg_top)
endef

$(foreach t,$(TB_START_TESTS),$(foreach r,$(TB_START_RUNS),$(eval $(call tb_start_run,$(t),$(r)))))

# Keep the pass lengths and frame results of a run, without cycle stamps
tb_start_trace = sed -n 's/^\[[0-9]*\] \(equalizer pass [0-9]*: .*\|decoder pass [0-9]*: .*\|frame .* checked: .*\)/\1/p'

test-tb-start-state: $(foreach t,$(TB_START_TESTS),$(foreach r,$(TB_START_RUNS),$(TB_START_DIR)/$(t)_$(r).log))
	@status=0; \
	for test in $(TB_START_TESTS); do \
	    for run in $(TB_START_RUNS); do \
	        log=$(TB_START_DIR)/$${test}_$${run}.log; \
	        $(tb_start_trace) $$log > $(TB_START_DIR)/$${test}_$${run}.trace; \
	        passes=$$(grep -c "pass [0-9]*:" $(TB_START_DIR)/$${test}_$${run}.trace); \
	        longest=$$(sed -n 's/^decoder pass [0-9]*: \([0-9]*\) cycles/\1/p' $(TB_START_DIR)/$${test}_$${run}.trace | sort -n | tail -1); \
	        if grep -q "^TEST $$test PASS" $$log; then verdict="outputs match the model"; \
	        else verdict="FAILED, see $$log"; status=1; fi; \
	        echo "tb-start-state: $$test from $$run: $$passes passes, longest decoder pass $$longest cycles, $$verdict"; \
	        if [ $$passes -eq 0 ]; then echo "tb-start-state: $$test from $$run: no pass lengths in $$log"; status=1; fi; \
	        if [ $$run != x ] && ! diff $(TB_START_DIR)/$${test}_x.trace $(TB_START_DIR)/$${test}_$${run}.trace; then \
	            echo "tb-start-state: $$test from $$run differs from the x start (lines above: < x, > random)"; status=1; \
	        fi; \
	    done; \
	done; \
	if [ $$status -eq 0 ]; then echo "TEST start-state PASS"; else echo "TEST start-state FAIL"; fi; \
	exit $$status

# Throughput case on the largest code
#
# The throughput test loads the code named t10240 and the frame set tput, and
# it takes both folders from plusargs. This run points them at folders where
# those names hold n16384 and frames of it, so the same measurement runs at
# N = 16,384 with the same ISI profile, 4 by 2 iterations and no early stop.
# Twelve frames let the test measure the rate and the decoder's busy share
# after the loop has filled.
TB_N16384_DIR    := $(TB_DIR)/n16384
TB_N16384_CASES  := $(TB_N16384_DIR)/cases
TB_N16384_FRAMES := $(TB_N16384_DIR)/frames
TB_N16384_COUNT  := 12
TB_CYCLES_n16384 := 1500000

TESTS += tb-throughput-n16384

.PHONY: test-tb-throughput-n16384

$(TB_N16384_FRAMES)/tput.sigma: $(TB_BUILDER) $(TB_CASES)/n16384.code $(TB_CASES)/n16384.gen $(TB_CASES)/ftn070_m3.isi \
    dv/tb/tests.mk
	@mkdir -p $(TB_N16384_FRAMES) $(TB_N16384_CASES)
	cp $(TB_CASES)/n16384.code $(TB_N16384_CASES)/t10240.code
	cp $(TB_CASES)/ftn070_m3.isi $(TB_N16384_CASES)/ftn070_m3.isi
	$(TB_BUILDER) --code $(TB_CASES)/n16384.code --gen $(TB_CASES)/n16384.gen --isi $(TB_CASES)/ftn070_m3.isi \
	    --ebn0 1 --seed 117 --frames $(TB_N16384_COUNT) --mem 3 --out $(TB_N16384_FRAMES)/tput

test-tb-throughput-n16384: $(TB_N16384_FRAMES)/tput.sigma
	@echo "tb-throughput-n16384: running the throughput test on n16384, loaded as profile t10240"
	$(call sim_run,$(TB_FILES),$(TB_CFILES),tb,$(TB_SEED),$(TB_N16384_DIR)/run,+test=throughput \
	    +frames=$(TB_N16384_FRAMES) +cases=$(TB_N16384_CASES) +max_cycles=$(TB_CYCLES_n16384) \
	    +tput_frames=$(TB_N16384_COUNT))
