# Pilot correlator unit tests

PILOT_SEED    ?= 1
PILOT_BUILD   := build/unit/pilot
PILOT_FILES   := +incdir+rtl +incdir+dv/model rtl/srg_pilot.v dv/unit/pilot/tb_pilot.sv
PILOT_REDUCED := +define+SRG_REDUCED
PILOT_CFILES  := dv/unit/pilot/pilot_dpi.c $(filter-out %_cli.c,$(wildcard dv/model/srg_model_*.c)) dv/model/srg_dpi.c
PILOT_TESTS   := pilot-full-sim pilot-full-vl pilot-reduced-sim pilot-reduced-vl

TESTS += $(PILOT_TESTS)

.PHONY: test-pilot-all $(addprefix test-,$(PILOT_TESTS))

test-pilot-all: $(addprefix test-,$(PILOT_TESTS))

test-pilot-full-sim:
	$(call sim_run,$(PILOT_FILES),$(PILOT_CFILES),tb_pilot,$(PILOT_SEED),$(PILOT_BUILD)/full_sim,+test=all)

PILOT_FULL_IMAGE    := $(call vl_image,$(PILOT_FILES),$(PILOT_CFILES),tb_pilot,$(PILOT_BUILD)/full_vl)
PILOT_REDUCED_IMAGE := $(call vl_image,$(PILOT_REDUCED) $(PILOT_FILES),$(PILOT_CFILES),tb_pilot,$(PILOT_BUILD)/reduced_vl)

$(call test_image,pilot-full-vl,$(PILOT_FULL_IMAGE))
$(call test_image,pilot-reduced-vl,$(PILOT_REDUCED_IMAGE))

test-pilot-full-vl:
	$(call vl_exec,$(PILOT_FULL_IMAGE),$(PILOT_SEED),$(PILOT_BUILD)/full_vl,+test=all)

test-pilot-reduced-sim:
	$(call sim_run,$(PILOT_REDUCED) $(PILOT_FILES),$(PILOT_CFILES),tb_pilot,$(PILOT_SEED),$(PILOT_BUILD)/reduced_sim,+test=all)

test-pilot-reduced-vl:
	$(call vl_exec,$(PILOT_REDUCED_IMAGE),$(PILOT_SEED),$(PILOT_BUILD)/reduced_vl,+test=all)
