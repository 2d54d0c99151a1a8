# LLR unit tests

LLR_SEED    ?= 1
LLR_BUILD   := build/unit/llr
LLR_FILES   := +incdir+rtl +incdir+dv/checkers rtl/srg_xc_coder.v rtl/srg_xc_expander.v rtl/srg_llr_ext.v rtl/srg_llr.v \
               dv/checkers/srg_chk_pkg.sv dv/checkers/srg_llr_chk.sv dv/unit/llr/tb_srg_llr.sv
LLR_REDUCED := +define+SRG_REDUCED
LLR_TESTS   := llr-full-sim llr-full-vl llr-reduced-sim llr-reduced-vl

TESTS += $(LLR_TESTS)

.PHONY: test-llr-all $(addprefix test-,$(LLR_TESTS))

test-llr-all: $(addprefix test-,$(LLR_TESTS))

test-llr-full-sim:
	$(call sim_run,$(LLR_FILES),,tb_srg_llr,$(LLR_SEED),$(LLR_BUILD)/full_sim,)

LLR_FULL_IMAGE    := $(call vl_image,$(LLR_FILES),,tb_srg_llr,$(LLR_BUILD)/full_vl)
LLR_REDUCED_IMAGE := $(call vl_image,$(LLR_REDUCED) $(LLR_FILES),,tb_srg_llr,$(LLR_BUILD)/reduced_vl)

$(call test_image,llr-full-vl,$(LLR_FULL_IMAGE))
$(call test_image,llr-reduced-vl,$(LLR_REDUCED_IMAGE))

test-llr-full-vl:
	$(call vl_exec,$(LLR_FULL_IMAGE),$(LLR_SEED),$(LLR_BUILD)/full_vl,)

test-llr-reduced-sim:
	$(call sim_run,$(LLR_REDUCED) $(LLR_FILES),,tb_srg_llr,$(LLR_SEED),$(LLR_BUILD)/reduced_sim,)

test-llr-reduced-vl:
	$(call vl_exec,$(LLR_REDUCED_IMAGE),$(LLR_SEED),$(LLR_BUILD)/reduced_vl,)
