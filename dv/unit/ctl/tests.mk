# Pass control unit tests

CTL_SEED     ?= 1
CTL_BUILD    := build/ctl
CTL_TB_FILES := dv/unit/ctl/ctl_rtl.f +incdir+dv/checkers dv/checkers/srg_chk_pkg.sv dv/checkers/srg_bcjr_psk8_chk.sv dv/unit/ctl/tb_srg_bcjr_ctl.sv
CTL_REDUCED  := +define+SRG_REDUCED

TESTS += ctl-full-sim ctl-full-vl ctl-reduced-sim ctl-reduced-vl

.PHONY: test-ctl-full-sim test-ctl-full-vl test-ctl-reduced-sim test-ctl-reduced-vl

test-ctl-full-sim:
	$(call sim_run,$(CTL_TB_FILES),,tb_srg_bcjr_ctl,$(CTL_SEED),$(CTL_BUILD)/full_sim,)

test-ctl-full-vl:
	$(call vl_run,$(CTL_TB_FILES),,tb_srg_bcjr_ctl,$(CTL_SEED),$(CTL_BUILD)/full_vl,)

test-ctl-reduced-sim:
	$(call sim_run,$(CTL_REDUCED) $(CTL_TB_FILES),,tb_srg_bcjr_ctl,$(CTL_SEED),$(CTL_BUILD)/reduced_sim,)

test-ctl-reduced-vl:
	$(call vl_run,$(CTL_REDUCED) $(CTL_TB_FILES),,tb_srg_bcjr_ctl,$(CTL_SEED),$(CTL_BUILD)/reduced_vl,)
