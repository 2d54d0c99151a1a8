# Interleaver unit tests

ILEAVE_SEED    ?= 1
ILEAVE_FILES   := rtl/srg_ram_sim.f rtl/srg_ileave.v +incdir+dv/checkers dv/checkers/srg_chk_pkg.sv dv/checkers/srg_ileave_chk.sv \
                  dv/checkers/srg_xcode_chk.sv dv/unit/ileave/tb_ileave.sv
ILEAVE_REDUCED := +define+SRG_REDUCED
ILEAVE_TESTS   := ileave-full-sim ileave-full-vl ileave-reduced-sim ileave-reduced-vl \
                  ileave-shapes-sim ileave-shapes-vl ileave-shapes-reduced-sim

TESTS += $(ILEAVE_TESTS)

.PHONY: test-ileave-all $(addprefix test-,$(ILEAVE_TESTS))

test-ileave-all: $(addprefix test-,$(ILEAVE_TESTS))

test-ileave-full-sim:
	$(call sim_run,$(ILEAVE_FILES),,tb_ileave,$(ILEAVE_SEED),build/unit/ileave/full_sim,)

# One Verilator image of each build. The full one runs both the default test
# and every shape, and is compiled with optimization, because the run of every
# shape costs far more without it than the optimization adds to the build.
ILEAVE_FULL_IMAGE    := $(call vl_image,$(ILEAVE_FILES),,tb_ileave,build/unit/ileave/full_vl,,$(VL_OPT_RUN))
ILEAVE_REDUCED_IMAGE := $(call vl_image,$(ILEAVE_REDUCED) $(ILEAVE_FILES),,tb_ileave,build/unit/ileave/reduced_vl)

$(call test_image,ileave-full-vl ileave-shapes-vl,$(ILEAVE_FULL_IMAGE))
$(call test_image,ileave-reduced-vl,$(ILEAVE_REDUCED_IMAGE))

test-ileave-full-vl:
	$(call vl_exec,$(ILEAVE_FULL_IMAGE),$(ILEAVE_SEED),build/unit/ileave/full_vl,)

test-ileave-reduced-sim:
	$(call sim_run,$(ILEAVE_REDUCED) $(ILEAVE_FILES),,tb_ileave,$(ILEAVE_SEED),build/unit/ileave/reduced_sim,)

test-ileave-reduced-vl:
	$(call vl_exec,$(ILEAVE_REDUCED_IMAGE),$(ILEAVE_SEED),build/unit/ileave/reduced_vl,)

# Every legal interleaver shape of each build
test-ileave-shapes-sim:
	$(call sim_run,$(ILEAVE_FILES),,tb_ileave,$(ILEAVE_SEED),build/unit/ileave/shapes_sim,+all_shapes)

test-ileave-shapes-vl:
	$(call vl_exec,$(ILEAVE_FULL_IMAGE),$(ILEAVE_SEED),build/unit/ileave/shapes_vl,+all_shapes)

test-ileave-shapes-reduced-sim:
	$(call sim_run,$(ILEAVE_REDUCED) $(ILEAVE_FILES),,tb_ileave,$(ILEAVE_SEED),build/unit/ileave/shapes_reduced_sim,+all_shapes)
