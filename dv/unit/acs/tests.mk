# Recursion unit tests

ACS_SEED     ?= 1
ACS_BUILD    := build/unit/acs
ACS_TB_FILES := rtl/srg_ram_sim.f +incdir+dv/checkers dv/checkers/srg_chk_pkg.sv dv/checkers/srg_eq_chk.sv rtl/srg_acs_pick.v rtl/srg_acs_fold.v \
                rtl/srg_acs_psk8_state.v rtl/srg_acs_fwd.v rtl/srg_acs_bwd.v dv/unit/acs/tb_srg_acs.sv
ACS_REDUCED  := +define+SRG_REDUCED

TESTS += acs-full-sim acs-full-vl acs-reduced-sim acs-reduced-vl

.PHONY: test-acs-full-sim test-acs-full-vl test-acs-reduced-sim test-acs-reduced-vl

test-acs-full-sim:
	$(call sim_run,$(ACS_TB_FILES),,tb_srg_acs,$(ACS_SEED),$(ACS_BUILD)/full_sim,)

ACS_FULL_IMAGE    := $(call vl_image,$(ACS_TB_FILES),,tb_srg_acs,$(ACS_BUILD)/full_vl)
ACS_REDUCED_IMAGE := $(call vl_image,$(ACS_REDUCED) $(ACS_TB_FILES),,tb_srg_acs,$(ACS_BUILD)/reduced_vl)

$(call test_image,acs-full-vl,$(ACS_FULL_IMAGE))
$(call test_image,acs-reduced-vl,$(ACS_REDUCED_IMAGE))

test-acs-full-vl:
	$(call vl_exec,$(ACS_FULL_IMAGE),$(ACS_SEED),$(ACS_BUILD)/full_vl,)

test-acs-reduced-sim:
	$(call sim_run,$(ACS_REDUCED) $(ACS_TB_FILES),,tb_srg_acs,$(ACS_SEED),$(ACS_BUILD)/reduced_sim,)

test-acs-reduced-vl:
	$(call vl_exec,$(ACS_REDUCED_IMAGE),$(ACS_SEED),$(ACS_BUILD)/reduced_vl,)
