# Branch metric unit tests

BMU_SEED    ?= 1
BMU_BUILD   := build/unit/bmu
BMU_MODEL   ?= dv/model
BMU_FILES   := +incdir+$(BMU_MODEL) +incdir+dv/checkers dv/unit/bmu/bmu_rtl.f dv/checkers/srg_chk_pkg.sv dv/checkers/srg_bmu_chk.sv \
               dv/unit/bmu/tb_srg_bmu.sv
BMU_REDUCED := +define+SRG_REDUCED
BMU_CFILES  := dv/unit/bmu/bmu_dpi.c $(filter-out %_cli.c,$(wildcard $(BMU_MODEL)/srg_model_*.c)) \
               $(BMU_MODEL)/srg_dpi.c
BMU_TESTS   := bmu-full-sim bmu-full-vl bmu-reduced-sim bmu-reduced-vl

TESTS += $(BMU_TESTS)

.PHONY: test-bmu-all $(addprefix test-,$(BMU_TESTS))

test-bmu-all: $(addprefix test-,$(BMU_TESTS))

test-bmu-full-sim:
	$(call sim_run,$(BMU_FILES),$(BMU_CFILES),tb_srg_bmu,$(BMU_SEED),$(BMU_BUILD)/full_sim,)

# The reference in C includes the model header
BMU_VL_FLAGS      := -CFLAGS -I$(abspath $(BMU_MODEL))
BMU_FULL_IMAGE    := $(call vl_image,$(BMU_FILES),$(BMU_CFILES),tb_srg_bmu,$(BMU_BUILD)/full_vl,$(BMU_VL_FLAGS))
BMU_REDUCED_IMAGE := $(call vl_image,$(BMU_REDUCED) $(BMU_FILES),$(BMU_CFILES),tb_srg_bmu,$(BMU_BUILD)/reduced_vl,$(BMU_VL_FLAGS))

$(call test_image,bmu-full-vl,$(BMU_FULL_IMAGE))
$(call test_image,bmu-reduced-vl,$(BMU_REDUCED_IMAGE))

test-bmu-full-vl:
	$(call vl_exec,$(BMU_FULL_IMAGE),$(BMU_SEED),$(BMU_BUILD)/full_vl,)

test-bmu-reduced-sim:
	$(call sim_run,$(BMU_REDUCED) $(BMU_FILES),$(BMU_CFILES),tb_srg_bmu,$(BMU_SEED),$(BMU_BUILD)/reduced_sim,)

test-bmu-reduced-vl:
	$(call vl_exec,$(BMU_REDUCED_IMAGE),$(BMU_SEED),$(BMU_BUILD)/reduced_vl,)
