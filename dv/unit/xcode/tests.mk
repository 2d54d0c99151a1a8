# Exchange coder and expander unit tests

XCODE_SEED    ?= 1
XCODE_BUILD   := build/unit/xcode
XCODE_FILES   := +incdir+rtl +incdir+dv/model rtl/srg_xc_coder.v rtl/srg_xc_expander.v dv/unit/xcode/tb_xcode.sv
XCODE_REDUCED := +define+SRG_REDUCED
XCODE_CFILES  := dv/unit/xcode/xcode_dpi.c dv/model/srg_model_xcode.c
XCODE_TESTS   := xcode-full-sim xcode-full-vl xcode-reduced-sim xcode-reduced-vl

TESTS += $(XCODE_TESTS)

.PHONY: test-xcode-all $(addprefix test-,$(XCODE_TESTS))

test-xcode-all: $(addprefix test-,$(XCODE_TESTS))

test-xcode-full-sim:
	$(call sim_run,$(XCODE_FILES),$(XCODE_CFILES),tb_xcode,$(XCODE_SEED),$(XCODE_BUILD)/full_sim,)

XCODE_FULL_IMAGE    := $(call vl_image,$(XCODE_FILES),$(XCODE_CFILES),tb_xcode,$(XCODE_BUILD)/full_vl)
XCODE_REDUCED_IMAGE := $(call vl_image,$(XCODE_REDUCED) $(XCODE_FILES),$(XCODE_CFILES),tb_xcode,$(XCODE_BUILD)/reduced_vl)

$(call test_image,xcode-full-vl,$(XCODE_FULL_IMAGE))
$(call test_image,xcode-reduced-vl,$(XCODE_REDUCED_IMAGE))

test-xcode-full-vl:
	$(call vl_exec,$(XCODE_FULL_IMAGE),$(XCODE_SEED),$(XCODE_BUILD)/full_vl,)

test-xcode-reduced-sim:
	$(call sim_run,$(XCODE_REDUCED) $(XCODE_FILES),$(XCODE_CFILES),tb_xcode,$(XCODE_SEED),$(XCODE_BUILD)/reduced_sim,)

test-xcode-reduced-vl:
	$(call vl_exec,$(XCODE_REDUCED_IMAGE),$(XCODE_SEED),$(XCODE_BUILD)/reduced_vl,)
