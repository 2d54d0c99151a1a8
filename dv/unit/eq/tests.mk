# Equalizer unit tests

EQ_SEED        ?= 1
EQ_BUILD       := build/eq
EQ_TB_FILES    := rtl/srg_ram_sim.f dv/unit/eq/eq_rtl.f +incdir+dv/checkers dv/checkers/srg_chk_pkg.sv dv/checkers/srg_eq_chk.sv \
                  dv/checkers/srg_cancel_chk.sv dv/checkers/srg_cancel_step_chk.sv dv/checkers/srg_llr_chk.sv \
                  dv/checkers/srg_bmu_chk.sv dv/checkers/srg_bcjr_psk8_chk.sv dv/checkers/srg_psk8_select_chk.sv \
                  dv/checkers/srg_psk8_frame_chk.sv dv/checkers/srg_psk8_mode_chk.sv dv/unit/eq/eq_psk8_bind.sv \
                  dv/unit/eq/tb_srg_eq.sv
EQ_REDUCED     := +define+SRG_REDUCED
EQ_SIM_CFILES  := dv/unit/eq/eq_dpi.c dv/model/srg_model_eq.c dv/model/srg_model_xcode.c

# Verilator compiles C sources as C++, so the model is built as C beforehand
EQ_MODEL_OBJ   := $(EQ_BUILD)/model/srg_model_eq.o $(EQ_BUILD)/model/srg_model_xcode.o
EQ_VL_CFILES   := dv/unit/eq/eq_dpi.c $(EQ_MODEL_OBJ)

$(EQ_BUILD)/model/%.o: dv/model/%.c dv/model/srg_model.h
	mkdir -p $(@D)
	$(CC) -std=c99 -O2 -c $< -o $@

TESTS += eq-full-sim eq-full-vl eq-reduced-sim eq-reduced-vl

.PHONY: test-eq-full-sim test-eq-full-vl test-eq-reduced-sim test-eq-reduced-vl

test-eq-full-sim:
	$(call sim_run,$(EQ_TB_FILES),$(EQ_SIM_CFILES),tb_srg_eq,$(EQ_SEED),$(EQ_BUILD)/full_sim,+test=all)

# The images take the model objects as prerequisites
EQ_FULL_IMAGE    := $(call vl_image,$(EQ_TB_FILES),$(EQ_VL_CFILES),tb_srg_eq,$(EQ_BUILD)/full_vl)
EQ_REDUCED_IMAGE := $(call vl_image,$(EQ_REDUCED) $(EQ_TB_FILES),$(EQ_VL_CFILES),tb_srg_eq,$(EQ_BUILD)/reduced_vl)

$(call test_image,eq-full-vl,$(EQ_FULL_IMAGE))

# Start the full image early, because its build and run are the longest of
# the unit tests
TEST_IMAGES += $(EQ_FULL_IMAGE)
$(call test_image,eq-reduced-vl,$(EQ_REDUCED_IMAGE))

test-eq-full-vl:
	$(call vl_exec,$(EQ_FULL_IMAGE),$(EQ_SEED),$(EQ_BUILD)/full_vl,+test=all)

test-eq-reduced-sim:
	$(call sim_run,$(EQ_REDUCED) $(EQ_TB_FILES),$(EQ_SIM_CFILES),tb_srg_eq,$(EQ_SEED),$(EQ_BUILD)/reduced_sim,+test=all)

test-eq-reduced-vl:
	$(call vl_exec,$(EQ_REDUCED_IMAGE),$(EQ_SEED),$(EQ_BUILD)/reduced_vl,+test=all)

# Build the shared model object once, before the tests run in parallel
TEST_PREP += $(EQ_MODEL_OBJ)
