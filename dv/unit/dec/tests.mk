# Decoder unit tests

DEC_SEED       ?= 1
DEC_FILES      := dv/unit/dec/dec.f
DEC_CFILES     := dv/unit/dec/dec_dpi.c dv/model/srg_model_code.c dv/model/srg_model_dec.c \
                  dv/model/srg_model_xcode.c
DEC_REDUCED    := +define+SRG_REDUCED
DEC_CASES      := dv/tests/cases

# Tests of each build and simulator
DEC_SIM_TESTS  := smoke zsweep stops codeword alternate overlap reuse abort throughput \
                  code-c1792_z224 code-r05_8192 code-n16384
DEC_VL_TESTS   := smoke zsweep stops reuse throughput
DEC_RSIM_TESTS := zsweep stops codeword alternate overlap abort code-c1536_z256 code-r05_2048
DEC_RVL_TESTS  := zsweep stops

DEC_TESTS := $(foreach test,$(DEC_SIM_TESTS),dec-$(test)-sim) \
             $(foreach test,$(DEC_VL_TESTS),dec-$(test)-vl) \
             $(foreach test,$(DEC_RSIM_TESTS),dec-reduced-$(test)-sim) \
             $(foreach test,$(DEC_RVL_TESTS),dec-reduced-$(test)-vl)

TESTS += $(DEC_TESTS)

.PHONY: test-dec-all $(addprefix test-,$(DEC_TESTS))

test-dec-all: $(addprefix test-,$(DEC_TESTS))

# Plusargs of a test name, code-NAME running the code file NAME
dec_args = $(if $(filter code-%,$(1)),+test=code +code=$(DEC_CASES)/$(patsubst code-%,%,$(1)).code,+test=$(1))

# One Verilator image of each build, which every Verilator test of that build
# runs with its own plusargs. Verilator builds the DPI sources as C++ and
# needs the model headers.
DEC_VL_FLAGS      := -CFLAGS -I$(abspath dv/model)
DEC_FULL_IMAGE    := $(call vl_image,$(DEC_FILES),$(DEC_CFILES),tb_dec,build/unit/dec/vl,$(DEC_VL_FLAGS))
DEC_REDUCED_IMAGE := $(call vl_image,$(DEC_REDUCED) $(DEC_FILES),$(DEC_CFILES),tb_dec,build/unit/dec/reduced_vl,$(DEC_VL_FLAGS))

$(call test_image,$(foreach test,$(DEC_VL_TESTS),dec-$(test)-vl),$(DEC_FULL_IMAGE))
$(call test_image,$(foreach test,$(DEC_RVL_TESTS),dec-reduced-$(test)-vl),$(DEC_REDUCED_IMAGE))

# Reused contexts start from random register and memory contents
test-dec-reuse-sim: SIM_RANDOM_INIT = srg_dec

define dec_rules
test-dec-$(1)-sim:
	$$(call sim_run,$$(DEC_FILES),$$(DEC_CFILES),tb_dec,$$(DEC_SEED),build/unit/dec/$(1)_sim,$$(call dec_args,$(1)))

test-dec-$(1)-vl: $$(DEC_FULL_IMAGE)
	$$(call vl_exec,$$(DEC_FULL_IMAGE),$$(DEC_SEED),build/unit/dec/$(1)_vl,$$(call dec_args,$(1)))

test-dec-reduced-$(1)-sim:
	$$(call sim_run,$$(DEC_REDUCED) $$(DEC_FILES),$$(DEC_CFILES),tb_dec,$$(DEC_SEED),build/unit/dec/reduced_$(1)_sim,$$(call dec_args,$(1)))

test-dec-reduced-$(1)-vl: $$(DEC_REDUCED_IMAGE)
	$$(call vl_exec,$$(DEC_REDUCED_IMAGE),$$(DEC_SEED),build/unit/dec/reduced_$(1)_vl,$$(call dec_args,$(1)))
endef

$(foreach test,$(sort $(DEC_SIM_TESTS) $(DEC_VL_TESTS) $(DEC_RSIM_TESTS) $(DEC_RVL_TESTS)),$(eval $(call dec_rules,$(test))))
