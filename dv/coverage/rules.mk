# Coverage builds and runs
#
# This file is read after the Makefile by the coverage target's own make, so
# every test list and file list of the other tests.mk files is defined. The
# build and run lines follow vl_run in tools/tools.mk, and the coverage flags
# come from there.

# $(call cov_build,NAME,FILELIST,CFILES,TOP,EXTRA,JOBS,FAST)
#
# Verilates into $(COV_DIR)/NAME/obj and then compiles VTOP there with the
# make of Verilator's makefile and dv/coverage/cxx.mk, FAST being the level of
# the evaluation code (-O0 when empty). Verilator gathers the generated C++
# into JOBS groups of about the same size, each compiled as one file, and
# leaves a file larger than a group on its own. Once VTOP is linked, the
# precompiled headers, objects and archives are deleted, because they take
# about three quarters of a top-level build's folder and nothing reads them,
# so a second build compiles everything again.
#
# Line coverage puts a counter in each element of the barrel rotator's level
# array, and Verilator then reports the array as circular logic. The warning
# is waived here only, because the builds without coverage do not raise it.
COV_VL_WAIVERS := -Wno-UNOPTFLAT

cov_build = mkdir -p $(COV_DIR)/$(1) && \
	echo "coverage: building $(1) ($(4))" && \
	start=$$(date +%s) && \
	{ $(VERILATOR) --cc --exe --main --timing --assert $(filter-out -j $(VL_JOBS),$(VL_FLAGS)) -j $(6) \
	    --output-groups $(6) $(COV_VL_WAIVERS) $(5) $(vl_coverage_build) --top-module $(4) \
	    -Mdir $(COV_DIR)/$(1)/obj -o V$(4) $(call tool_files,$(2)) $(abspath $(3)) && \
	  verilated=$$(date +%s) && \
	  make -C $(COV_DIR)/$(1)/obj -f V$(4).mk -f $(abspath dv/coverage/cxx.mk) -j $(6) COV_CXX_FAST='$(7)' \
	      VM_GLOBAL_FAST= VM_GLOBAL_SLOW= USER_LDLIBS=$(abspath $(COV_RUNTIME)) && \
	  rm -f $(addprefix $(COV_DIR)/$(1)/obj/,*.gch *.o *.a); } > $(COV_DIR)/$(1)/build.log 2>&1 || \
	    { tail -n 60 $(COV_DIR)/$(1)/build.log; echo "coverage: build $(1) FAILED"; exit 1; } ; \
	echo "coverage: built $(1) in $$(( $$(date +%s) - start )) s, $$(( verilated - start )) s of it verilating"

# Runtime library
#
# Every coverage build links one archive of the Verilator runtime, built once
# here with the same options from a module of its own, in place of compiling
# the runtime again in each folder, which took about 17 CPU seconds a build.
COV_RUNTIME := $(COV_DIR)/runtime/obj/libverilated_cov.a

$(COV_RUNTIME): dv/coverage/srg_cov_runtime.sv dv/coverage/cxx.mk
	@mkdir -p $(COV_DIR)/runtime
	@echo "coverage: building the runtime library"
	@{ $(VERILATOR) --cc --exe --main --timing --assert $(filter-out -j $(VL_JOBS),$(VL_FLAGS)) -j $(COV_TB_JOBS) \
	    $(vl_coverage_build) --top-module srg_cov_runtime -Mdir $(COV_DIR)/runtime/obj dv/coverage/srg_cov_runtime.sv && \
	  make -C $(COV_DIR)/runtime/obj -f Vsrg_cov_runtime.mk -f $(abspath dv/coverage/cxx.mk) -j $(COV_TB_JOBS) \
	      coverage-runtime; } > $(COV_DIR)/runtime/build.log 2>&1 || \
	    { tail -n 60 $(COV_DIR)/runtime/build.log; echo "coverage: runtime library FAILED"; exit 1; }
	@echo "coverage: built the runtime library"

# $(call cov_exec,TEST,BUILD,TOP,PLUSARGS,PASSLINE)
#
# A run passes when the binary exits with 0, its log has no error and has
# the testbench's pass line, and it wrote its coverage file.
cov_exec = rm -rf $(COV_RUNS)/$(1) && mkdir -p $(COV_RUNS)/$(1) && \
	echo "coverage: $(1) started" && \
	start=$$(date +%s); \
	$(COV_DIR)/$(2)/obj/V$(3) +verilator+seed+$(COV_SEED) +verilator+rand+reset+2 \
	    $(call vl_coverage_run,$(COV_RUNS)/$(1)) +seed=$(COV_SEED) $(4) > $(COV_RUNS)/$(1)/run.log 2>&1; \
	status=$$?; seconds=$$(( $$(date +%s) - start )); \
	verdict=pass; \
	if [ $$status -ne 0 ]; then verdict="fail (exit $$status)"; \
	elif grep -q '^%Error' $(COV_RUNS)/$(1)/run.log; then verdict="fail (error in log)"; \
	elif ! grep -q '$(5)' $(COV_RUNS)/$(1)/run.log; then verdict="fail (no pass line)"; \
	elif [ ! -s $(COV_RUNS)/$(1)/coverage.dat ]; then verdict="fail (no coverage.dat)"; \
	fi; \
	echo "$$verdict $$seconds" > $(COV_RUNS)/$(1)/result; \
	echo "coverage: $(1) $$verdict in $$seconds s"; \
	[ "$$verdict" = pass ] || { tail -n 20 $(COV_RUNS)/$(1)/run.log; exit 1; }

# Builds of each testbench configuration
COV_BUILDS :=

# $(call cov_config,NAME,FILELIST,CFILES,TOP,EXTRA,JOBS,PREREQUISITES,FAST)
define cov_config
COV_BUILDS += $(1)
.PHONY: cov-build-$(1)
cov-build-$(1): $(7) $(COV_RUNTIME)
	@$$(call cov_build,$(1),$(2),$(3),$(4),$(5),$(6),$(8))
endef

# $(call cov_test,TEST,BUILD,TOP,PLUSARGS,PASSLINE,PREREQUISITES)
COV_TESTS :=

define cov_test
COV_TESTS += $(1)
.PHONY: cov-run-$(1)
cov-run-$(1): cov-build-$(2) $(6)
	@$$(call cov_exec,$(1),$(2),$(3),$(4),$(5))
endef

# Top level, full build
#
# The top-level tests are split between three builds, two of the QPSK tests
# with the random test and one of the 8PSK tests. Every test that a build
# compiles goes into the one coroutine of the testbench, which the compiler
# takes more than linear time on (dv/coverage/cxx.mk), so a build of every
# test would compile for too long on one core. The RTL, the checkers and the
# cover module make most of the rest and are compiled again in every build,
# so more builds would cost more than they save. Every test of the full build
# and the random test run here, and a test that no group names stops make.
#
# The evaluation code of these builds is compiled at -O1, which makes the runs
# about four times faster. The three options after it leave out the passes
# whose alias walks took over half of the optimizer's time on the long
# evaluation functions, and the runs were no slower without them.
COV_TB_FILES  := $(TB_FILES) dv/coverage/srg_cover.sv
COV_TB_FAST   := -O1 -fno-tree-dse -fno-tree-fre -fno-ipa-modref
COV_TB_GROUPS := 1 2 psk8
COV_TB_GROUP_1 := smoke main reject profiles reset throughput stops pilot_short pilot_slots xcode_saturated \
    xcode_ties xcode_windows abort short early flush cancel_early pilot_periods pilot_mixed pilot_reject pilot_regs
COV_TB_GROUP_2 := random cancel_windows cancel_abort cancel_legacy pilot_back_to_back pilot_reset pilot_sat \
    xcode_cancel rails cancel_profiles cancel_rails cancel_throughput pilot_modes pilot_cancel pilot_throughput \
    pilot_abort xcode_pilot xcode_abort
COV_TB_GROUP_psk8 := psk8_shapes psk8_rails psk8_cancel psk8_pilot psk8_n16384 psk8_throughput $(TB_PSK8_MIX_TESTS)

COV_TB_NAMES  := $(TB_TESTS) random

cov_tb_build = $(addprefix tb,$(foreach group,$(COV_TB_GROUPS),$(if $(filter $(1),$(COV_TB_GROUP_$(group))),$(group))))

$(foreach test,$(COV_TB_NAMES),$(if $(filter 1,$(words $(call cov_tb_build,$(test)))),, \
    $(error coverage: top-level test $(test) must be in exactly one of $(addprefix COV_TB_GROUP_,$(COV_TB_GROUPS)))))

$(foreach group,$(COV_TB_GROUPS),$(eval $(call cov_config,tb$(group),$(COV_TB_FILES) \
    $(call tb_listed,$(COV_TB_GROUP_$(group))),$(TB_CFILES),tb,,$(COV_TB_JOBS),,$(COV_TB_FAST))))
$(foreach test,$(TB_TESTS),$(eval $(call cov_test,tb-$(test)-vl,$(call cov_tb_build,$(test)),tb,$(TB_VL_ARGS) +test=$(test) \
    +frames=$(COV_TB_FRAMES) +cases=$(TB_CASES) +max_cycles=$(TB_CYCLES_$(test)),TEST $(test) PASS,coverage-tb-frames)))
$(eval $(call cov_test,tb-random-vl,$(call cov_tb_build,random),tb,$(TB_VL_ARGS) +test=random +frames=$(COV_TB_FRAMES) \
    +cases=$(TB_CASES) +max_cycles=$(TB_CYCLES_random) +random_frames=$(TB_RANDOM_FRAMES),TEST random PASS,coverage-tb-frames))
$(eval $(call cov_test,tb-random-psk8-vl,$(call cov_tb_build,random),tb,$(TB_VL_ARGS) +test=random \
    +frames=$(COV_TB_FRAMES) +cases=$(TB_CASES) +max_cycles=$(TB_CYCLES_random) +random_frames=$(TB_RANDOM_FRAMES) \
    +random_psk8=1,TEST random PASS,coverage-tb-frames))

# Decoder, with the cover points, whose exchange code points are bound into
# srg_ldpc_dp
COV_DEC_COVER := dv/coverage/srg_cover.sv

$(eval $(call cov_config,dec,$(DEC_FILES) $(COV_DEC_COVER),$(DEC_CFILES),tb_dec,-CFLAGS -I$(abspath dv/model),$(COV_UNIT_JOBS)))
$(eval $(call cov_config,dec_reduced,$(DEC_REDUCED) $(DEC_FILES) $(COV_DEC_COVER),$(DEC_CFILES),tb_dec,-CFLAGS -I$(abspath dv/model),$(COV_UNIT_JOBS)))
$(foreach test,$(DEC_VL_TESTS),$(eval $(call cov_test,dec-$(test)-vl,dec,tb_dec,$(call dec_args,$(test)),all match the model)))
$(foreach test,$(DEC_RVL_TESTS),$(eval $(call cov_test,dec-reduced-$(test)-vl,dec_reduced,tb_dec,$(call dec_args,$(test)),all match the model)))

# Equalizer, with the C model built beforehand as in its own tests
#
# The equalizer and front end builds also take the cover points, whose
# cancellation points are bound into srg_eq and srg_cancel.
COV_CANCEL_COVER := dv/coverage/srg_cover.sv

COV_EQ_MODEL_OBJ := $(COV_DIR)/eq_model/srg_model_eq.o $(COV_DIR)/eq_model/srg_model_xcode.o
COV_EQ_CFILES    := dv/unit/eq/eq_dpi.c $(COV_EQ_MODEL_OBJ)

$(COV_DIR)/eq_model/%.o: dv/model/%.c dv/model/srg_model.h
	mkdir -p $(@D)
	$(CC) -std=c99 -O2 -c $< -o $@

$(eval $(call cov_config,eq,$(EQ_TB_FILES) $(COV_CANCEL_COVER),$(COV_EQ_CFILES),tb_srg_eq,,$(COV_UNIT_JOBS),$(COV_EQ_MODEL_OBJ)))
$(eval $(call cov_config,eq_reduced,$(EQ_REDUCED) $(EQ_TB_FILES) $(COV_CANCEL_COVER),$(COV_EQ_CFILES),tb_srg_eq,,$(COV_UNIT_JOBS),$(COV_EQ_MODEL_OBJ)))
$(eval $(call cov_test,eq-full-vl,eq,tb_srg_eq,+test=all,tb_srg_eq: PASS))
$(eval $(call cov_test,eq-reduced-vl,eq_reduced,tb_srg_eq,+test=all,tb_srg_eq: PASS))

# Cancellation front end, on the whole model for the 8PSK soft symbols
COV_CANCEL_CFILES := $(CANCEL_VL_CFILES)

$(eval $(call cov_config,cancel,$(CANCEL_FILES) $(COV_CANCEL_COVER),$(COV_CANCEL_CFILES),tb_cancel,,$(COV_UNIT_JOBS),$(CANCEL_MODEL_OBJ)))
$(eval $(call cov_test,cancel-full-vl,cancel,tb_cancel,+test=all,tb_cancel: PASS))

# LLR unit in both modes
$(eval $(call cov_config,llr,$(LLR_FILES),,tb_srg_llr,,$(COV_UNIT_JOBS)))
$(eval $(call cov_config,llr_reduced,$(LLR_REDUCED) $(LLR_FILES),,tb_srg_llr,,$(COV_UNIT_JOBS)))
$(eval $(call cov_test,llr-full-vl,llr,tb_srg_llr,,tb_srg_llr: PASS))
$(eval $(call cov_test,llr-reduced-vl,llr_reduced,tb_srg_llr,,tb_srg_llr: PASS))

# Recursions in both modulations
$(eval $(call cov_config,acs,$(ACS_TB_FILES),,tb_srg_acs,,$(COV_UNIT_JOBS)))
$(eval $(call cov_config,acs_reduced,$(ACS_REDUCED) $(ACS_TB_FILES),,tb_srg_acs,,$(COV_UNIT_JOBS)))
$(eval $(call cov_test,acs-full-vl,acs,tb_srg_acs,,tb_srg_acs: PASS))
$(eval $(call cov_test,acs-reduced-vl,acs_reduced,tb_srg_acs,,tb_srg_acs: PASS))

# Branch metrics in both modulations
$(eval $(call cov_config,bmu,$(BMU_FILES),$(BMU_CFILES),tb_srg_bmu,-CFLAGS -I$(abspath $(BMU_MODEL)),$(COV_UNIT_JOBS)))
$(eval $(call cov_config,bmu_reduced,$(BMU_REDUCED) $(BMU_FILES),$(BMU_CFILES),tb_srg_bmu,-CFLAGS -I$(abspath $(BMU_MODEL)),$(COV_UNIT_JOBS)))
$(eval $(call cov_test,bmu-full-vl,bmu,tb_srg_bmu,,tb_srg_bmu: PASS))
$(eval $(call cov_test,bmu-reduced-vl,bmu_reduced,tb_srg_bmu,,tb_srg_bmu: PASS))

# Pass control with the 8PSK schedule
$(eval $(call cov_config,ctl,$(CTL_TB_FILES),,tb_srg_bcjr_ctl,,$(COV_UNIT_JOBS)))
$(eval $(call cov_config,ctl_reduced,$(CTL_REDUCED) $(CTL_TB_FILES),,tb_srg_bcjr_ctl,,$(COV_UNIT_JOBS)))
$(eval $(call cov_test,ctl-full-vl,ctl,tb_srg_bcjr_ctl,,tb_srg_bcjr_ctl: PASS))
$(eval $(call cov_test,ctl-reduced-vl,ctl_reduced,tb_srg_bcjr_ctl,,tb_srg_bcjr_ctl: PASS))

# Pilot correlator
$(eval $(call cov_config,pilot,$(PILOT_FILES),$(PILOT_CFILES),tb_pilot,,$(COV_UNIT_JOBS)))
$(eval $(call cov_config,pilot_reduced,$(PILOT_REDUCED) $(PILOT_FILES),$(PILOT_CFILES),tb_pilot,,$(COV_UNIT_JOBS)))
$(eval $(call cov_test,pilot-full-vl,pilot,tb_pilot,+test=all,tb_pilot: PASS))
$(eval $(call cov_test,pilot-reduced-vl,pilot_reduced,tb_pilot,+test=all,tb_pilot: PASS))

# Frame flow
$(eval $(call cov_config,flow,$(FLOW_FILES),,tb_flow,$(FLOW_VL_FLAGS),$(COV_UNIT_JOBS)))
$(foreach test,$(FLOW_VL_TESTS),$(eval $(call cov_test,flow-vl-$(test),flow,tb_flow,+test=$(test),tb_flow: PASS)))

# The loop scenario runs here as well, although its own test runs only in
# the simulator. Its long busy tails are the only stimulus that leaves both
# contexts waiting for one unit, which the loop's oldest-first pick needs.
$(eval $(call cov_test,flow-vl-loop,flow,tb_flow,+test=loop,tb_flow: PASS))

# Interleaver
$(eval $(call cov_config,ileave,$(ILEAVE_FILES),,tb_ileave,,$(COV_UNIT_JOBS)))
$(eval $(call cov_config,ileave_reduced,$(ILEAVE_REDUCED) $(ILEAVE_FILES),,tb_ileave,,$(COV_UNIT_JOBS)))
$(eval $(call cov_test,ileave-full-vl,ileave,tb_ileave,,tb_ileave: PASS))
$(eval $(call cov_test,ileave-shapes-vl,ileave,tb_ileave,+all_shapes,tb_ileave: PASS))
$(eval $(call cov_test,ileave-reduced-vl,ileave_reduced,tb_ileave,,tb_ileave: PASS))

# Exchange coder and expander
$(eval $(call cov_config,xcode,$(XCODE_FILES),$(XCODE_CFILES),tb_xcode,,$(COV_UNIT_JOBS)))
$(eval $(call cov_config,xcode_reduced,$(XCODE_REDUCED) $(XCODE_FILES),$(XCODE_CFILES),tb_xcode,,$(COV_UNIT_JOBS)))
$(eval $(call cov_test,xcode-full-vl,xcode,tb_xcode,,tb_xcode: PASS))
$(eval $(call cov_test,xcode-reduced-vl,xcode_reduced,tb_xcode,,tb_xcode: PASS))

# RAM wrappers
$(eval $(call cov_config,ram_1p,$(RAM_TB_FILES) dv/unit/ram/tb_ram_1p.sv,,tb_ram_1p,,$(COV_UNIT_JOBS)))
$(eval $(call cov_config,ram_1r1w,$(RAM_TB_FILES) dv/unit/ram/tb_ram_1r1w.sv,,tb_ram_1r1w,,$(COV_UNIT_JOBS)))
$(eval $(call cov_test,unit_ram_1p_vl,ram_1p,tb_ram_1p,,^PASS))
$(eval $(call cov_test,unit_ram_1r1w_vl,ram_1r1w,tb_ram_1r1w,,^PASS))

# Register block, with the case list made as in its own tests
COV_REGS_CASES := $(COV_DIR)/regs_cases.txt

$(COV_REGS_CASES): $(wildcard dv/tests/cases/*.code)
	@mkdir -p $(@D)
	@test -n "$^" || { echo "coverage: no case files in dv/tests/cases"; exit 1; }
	@for f in $^; do echo $$f; done > $@

$(eval $(call cov_config,regs,$(REGS_FILES),$(REGS_CFILES),tb_regs,,$(COV_UNIT_JOBS)))
$(eval $(call cov_config,regs_reduced,$(REGS_REDUCED) $(REGS_FILES),$(REGS_CFILES),tb_regs,,$(COV_UNIT_JOBS)))
$(eval $(call cov_test,regs-vl,regs,tb_regs,,tb_regs: PASS))
$(eval $(call cov_test,regs-check-vl,regs,tb_regs,+cases=$(COV_REGS_CASES),tb_regs: PASS,$(COV_REGS_CASES)))
$(eval $(call cov_test,regs-reduced-vl,regs_reduced,tb_regs,,tb_regs: PASS))

.PHONY: coverage-runs

# Order of the runs
#
# The top-level builds are asked for first because they are the longest. The
# unit runs follow, so they fill the other jobs while those build. Make passes
# over a run whose build is still compiling and comes back to it only after
# it has started every job behind it, so the top-level runs come last, those
# with the highest watchdog limit first, so no long run starts when the others
# are nearly done.
COV_TB_RUNS   := $(filter tb-%,$(COV_TESTS))
COV_UNIT_RUNS := $(filter-out tb-%,$(COV_TESTS))
COV_TB_ORDER  := $(shell printf '%s\n' $(foreach test,$(COV_TB_RUNS),$(TB_CYCLES_$(patsubst tb-%-vl,%,$(test))):$(test)) | \
    sort -t: -k1,1nr -k2,2 | cut -d: -f2)

coverage-runs: $(addprefix cov-build-tb,$(COV_TB_GROUPS)) $(addprefix cov-run-,$(COV_UNIT_RUNS) $(COV_TB_ORDER))

.PHONY: coverage-list

coverage-list:
	@echo $(COV_TESTS)
