# Cancellation front end unit tests

CANCEL_SEED       ?= 1
CANCEL_BUILD      := build/unit/cancel
CANCEL_FILES      := +incdir+rtl +incdir+dv/checkers rtl/srg_cancel.v dv/checkers/srg_chk_pkg.sv dv/checkers/srg_cancel_step_chk.sv \
                     dv/unit/cancel/tb_cancel.sv
CANCEL_REDUCED    := +define+SRG_REDUCED

# The 8PSK soft symbols come from the DPI layer of the reference model, which
# needs the whole model. CANCEL_MODEL names the folder of the model sources.
CANCEL_MODEL      ?= dv/model
CANCEL_MODEL_SRCS := $(filter-out %_cli.c,$(wildcard $(CANCEL_MODEL)/srg_model_*.c)) $(CANCEL_MODEL)/srg_dpi.c
CANCEL_SIM_CFILES := dv/unit/cancel/cancel_dpi.c $(CANCEL_MODEL_SRCS)

# Verilator compiles C sources as C++, so the model is built as C beforehand
CANCEL_MODEL_OBJ  := $(patsubst $(CANCEL_MODEL)/%.c,$(CANCEL_BUILD)/model/%.o,$(CANCEL_MODEL_SRCS))
CANCEL_VL_CFILES  := dv/unit/cancel/cancel_dpi.c $(CANCEL_MODEL_OBJ)

$(CANCEL_BUILD)/model/%.o: $(CANCEL_MODEL)/%.c $(CANCEL_MODEL)/srg_model.h
	mkdir -p $(@D)
	$(CC) -std=c99 -O2 -c $< -o $@

CANCEL_TESTS := cancel-full-sim cancel-full-vl cancel-reduced-sim cancel-reduced-vl

TESTS += $(CANCEL_TESTS)

.PHONY: test-cancel-all $(addprefix test-,$(CANCEL_TESTS))

test-cancel-all: $(addprefix test-,$(CANCEL_TESTS))

test-cancel-full-sim:
	$(call sim_run,$(CANCEL_FILES),$(CANCEL_SIM_CFILES),tb_cancel,$(CANCEL_SEED),$(CANCEL_BUILD)/full_sim,+test=all)

# The images take the model objects as prerequisites
CANCEL_FULL_IMAGE    := $(call vl_image,$(CANCEL_FILES),$(CANCEL_VL_CFILES),tb_cancel,$(CANCEL_BUILD)/full_vl)
CANCEL_REDUCED_IMAGE := $(call vl_image,$(CANCEL_REDUCED) $(CANCEL_FILES),$(CANCEL_VL_CFILES),tb_cancel,$(CANCEL_BUILD)/reduced_vl)

$(call test_image,cancel-full-vl,$(CANCEL_FULL_IMAGE))
$(call test_image,cancel-reduced-vl,$(CANCEL_REDUCED_IMAGE))

test-cancel-full-vl:
	$(call vl_exec,$(CANCEL_FULL_IMAGE),$(CANCEL_SEED),$(CANCEL_BUILD)/full_vl,+test=all)

test-cancel-reduced-sim:
	$(call sim_run,$(CANCEL_REDUCED) $(CANCEL_FILES),$(CANCEL_SIM_CFILES),tb_cancel,$(CANCEL_SEED),$(CANCEL_BUILD)/reduced_sim,+test=all)

test-cancel-reduced-vl:
	$(call vl_exec,$(CANCEL_REDUCED_IMAGE),$(CANCEL_SEED),$(CANCEL_BUILD)/reduced_vl,+test=all)

# Build the model object once, before the tests run in parallel
TEST_PREP += $(CANCEL_MODEL_OBJ)

# Synthesis of the unit alone at the slow corner with the chip's constraints,
# so every port keeps the budget it has at the top
.PHONY: synth-cancel

synth-cancel:
	$(call syn_run,+incdir+rtl rtl/srg_cancel.v,srg_cancel,syn/srg.sdc,,build/synth-cancel)
