# Cancellation front end unit tests

CANCEL_SEED       ?= 1
CANCEL_BUILD      := build/unit/cancel
CANCEL_FILES      := +incdir+rtl rtl/srg_cancel.v dv/unit/cancel/tb_cancel.sv
CANCEL_REDUCED    := +define+SRG_REDUCED
CANCEL_SIM_CFILES := dv/unit/cancel/cancel_dpi.c dv/model/srg_model_eq.c dv/model/srg_model_xcode.c

# Verilator compiles C sources as C++, so the model is built as C beforehand
CANCEL_MODEL_OBJ  := $(CANCEL_BUILD)/model/srg_model_eq.o $(CANCEL_BUILD)/model/srg_model_xcode.o
CANCEL_VL_CFILES  := dv/unit/cancel/cancel_dpi.c $(CANCEL_MODEL_OBJ)

$(CANCEL_BUILD)/model/%.o: dv/model/%.c dv/model/srg_model.h
	mkdir -p $(@D)
	$(CC) -std=c99 -O2 -c $< -o $@

CANCEL_TESTS := cancel-full-sim cancel-full-vl cancel-reduced-sim cancel-reduced-vl

TESTS += $(CANCEL_TESTS)

.PHONY: test-cancel-all $(addprefix test-,$(CANCEL_TESTS))

test-cancel-all: $(addprefix test-,$(CANCEL_TESTS))

test-cancel-full-sim:
	$(call sim_run,$(CANCEL_FILES),$(CANCEL_SIM_CFILES),tb_cancel,$(CANCEL_SEED),$(CANCEL_BUILD)/full_sim,+test=all)

test-cancel-full-vl: $(CANCEL_MODEL_OBJ)
	$(call vl_run,$(CANCEL_FILES),$(CANCEL_VL_CFILES),tb_cancel,$(CANCEL_SEED),$(CANCEL_BUILD)/full_vl,+test=all)

test-cancel-reduced-sim:
	$(call sim_run,$(CANCEL_REDUCED) $(CANCEL_FILES),$(CANCEL_SIM_CFILES),tb_cancel,$(CANCEL_SEED),$(CANCEL_BUILD)/reduced_sim,+test=all)

test-cancel-reduced-vl: $(CANCEL_MODEL_OBJ)
	$(call vl_run,$(CANCEL_REDUCED) $(CANCEL_FILES),$(CANCEL_VL_CFILES),tb_cancel,$(CANCEL_SEED),$(CANCEL_BUILD)/reduced_vl,+test=all)

# Build the model object once, before the tests run in parallel
TEST_PREP += $(CANCEL_MODEL_OBJ)
