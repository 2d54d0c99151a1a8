# Pass control unit tests

CTL_SEED     ?= 1
CTL_BUILD    := build/ctl
CTL_TB_FILES := dv/unit/ctl/ctl_rtl.f +incdir+dv/checkers dv/checkers/srg_chk_pkg.sv dv/checkers/srg_bcjr_psk8_chk.sv dv/unit/ctl/tb_srg_bcjr_ctl.sv
CTL_REDUCED  := +define+SRG_REDUCED

TESTS += ctl-full-sim ctl-full-vl ctl-reduced-sim ctl-reduced-vl

.PHONY: test-ctl-full-sim test-ctl-full-vl test-ctl-reduced-sim test-ctl-reduced-vl

test-ctl-full-sim:
	$(call sim_run,$(CTL_TB_FILES),,tb_srg_bcjr_ctl,$(CTL_SEED),$(CTL_BUILD)/full_sim,)

CTL_FULL_IMAGE    := $(call vl_image,$(CTL_TB_FILES),,tb_srg_bcjr_ctl,$(CTL_BUILD)/full_vl)
CTL_REDUCED_IMAGE := $(call vl_image,$(CTL_REDUCED) $(CTL_TB_FILES),,tb_srg_bcjr_ctl,$(CTL_BUILD)/reduced_vl)

$(call test_image,ctl-full-vl,$(CTL_FULL_IMAGE))
$(call test_image,ctl-reduced-vl,$(CTL_REDUCED_IMAGE))

test-ctl-full-vl:
	$(call vl_exec,$(CTL_FULL_IMAGE),$(CTL_SEED),$(CTL_BUILD)/full_vl,)

test-ctl-reduced-sim:
	$(call sim_run,$(CTL_REDUCED) $(CTL_TB_FILES),,tb_srg_bcjr_ctl,$(CTL_SEED),$(CTL_BUILD)/reduced_sim,)

test-ctl-reduced-vl:
	$(call vl_exec,$(CTL_REDUCED_IMAGE),$(CTL_SEED),$(CTL_BUILD)/reduced_vl,)
