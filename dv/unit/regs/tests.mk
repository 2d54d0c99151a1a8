# Register block unit tests

REGS_SEED    ?= 1
REGS_DIR     := build/unit/regs
REGS_FILES   := rtl/srg_ram_sim.f rtl/srg_prof_check.v rtl/srg_regs.v rtl/srg_regs_est.v \
                +incdir+dv/checkers dv/checkers/srg_chk_pkg.sv dv/checkers/srg_regs_chk.sv dv/unit/regs/tb_regs.sv
REGS_CFILES  := $(filter-out %_cli.c,$(wildcard dv/model/srg_model_*.c)) dv/model/srg_dpi.c
REGS_REDUCED := +define+SRG_REDUCED
REGS_TESTS   := regs-sim regs-vl regs-reduced-sim regs-reduced-vl regs-check regs-check-vl regs-check-reduced regs-header

TESTS += $(REGS_TESTS)

.PHONY: test-regs-all $(addprefix test-,$(REGS_TESTS))

test-regs-all: $(addprefix test-,$(REGS_TESTS))

test-regs-sim:
	$(call sim_run,$(REGS_FILES),$(REGS_CFILES),tb_regs,$(REGS_SEED),$(REGS_DIR)/sim,)

# One Verilator image of each build. The full one runs both the default test
# and the profile checks of the case files.
REGS_FULL_IMAGE    := $(call vl_image,$(REGS_FILES),$(REGS_CFILES),tb_regs,$(REGS_DIR)/vl)
REGS_REDUCED_IMAGE := $(call vl_image,$(REGS_REDUCED) $(REGS_FILES),$(REGS_CFILES),tb_regs,$(REGS_DIR)/reduced_vl)

$(call test_image,regs-vl regs-check-vl,$(REGS_FULL_IMAGE))
$(call test_image,regs-reduced-vl,$(REGS_REDUCED_IMAGE))

test-regs-vl:
	$(call vl_exec,$(REGS_FULL_IMAGE),$(REGS_SEED),$(REGS_DIR)/vl,)

test-regs-reduced-sim:
	$(call sim_run,$(REGS_REDUCED) $(REGS_FILES),$(REGS_CFILES),tb_regs,$(REGS_SEED),$(REGS_DIR)/reduced_sim,)

test-regs-reduced-vl:
	$(call vl_exec,$(REGS_REDUCED_IMAGE),$(REGS_SEED),$(REGS_DIR)/reduced_vl,)

# Profile checks of the case files, which must exist
$(REGS_DIR)/cases.txt: $(wildcard dv/tests/cases/*.code)
	@mkdir -p $(REGS_DIR)
	@test -n "$^" || { echo "regs: no case files in dv/tests/cases"; exit 1; }
	@for f in $^; do echo $$f; done > $@

test-regs-check: $(REGS_DIR)/cases.txt
	$(call sim_run,$(REGS_FILES),$(REGS_CFILES),tb_regs,$(REGS_SEED),$(REGS_DIR)/check,+cases=$(REGS_DIR)/cases.txt)

test-regs-check-vl: $(REGS_DIR)/cases.txt
	$(call vl_exec,$(REGS_FULL_IMAGE),$(REGS_SEED),$(REGS_DIR)/check_vl,+cases=$(REGS_DIR)/cases.txt)

test-regs-check-reduced: $(REGS_DIR)/cases.txt
	$(call sim_run,$(REGS_REDUCED) $(REGS_FILES),$(REGS_CFILES),tb_regs,$(REGS_SEED),$(REGS_DIR)/check_reduced,+cases=$(REGS_DIR)/cases.txt)

# Software header against the shared definitions
test-regs-header:
	python3 dv/unit/regs/check_header.py $(REGS_DIR)/header
