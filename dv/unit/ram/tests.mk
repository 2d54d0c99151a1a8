# RAM wrapper tests

RAM_SEED      ?= 1
RAM_TB_FILES  := rtl/srg_ram_sim.f dv/unit/ram/tb_ram_checker.sv

TESTS += unit_ram_1p_sim unit_ram_1p_vl unit_ram_1r1w_sim unit_ram_1r1w_vl

.PHONY: test-unit_ram_1p_sim test-unit_ram_1p_vl test-unit_ram_1r1w_sim test-unit_ram_1r1w_vl

test-unit_ram_1p_sim:
	$(call sim_run,$(RAM_TB_FILES) dv/unit/ram/tb_ram_1p.sv,,tb_ram_1p,$(RAM_SEED),build/unit/ram/1p_sim,)

RAM_1P_IMAGE   := $(call vl_image,$(RAM_TB_FILES) dv/unit/ram/tb_ram_1p.sv,,tb_ram_1p,build/unit/ram/1p_vl)
RAM_1R1W_IMAGE := $(call vl_image,$(RAM_TB_FILES) dv/unit/ram/tb_ram_1r1w.sv,,tb_ram_1r1w,build/unit/ram/1r1w_vl)

$(call test_image,unit_ram_1p_vl,$(RAM_1P_IMAGE))
$(call test_image,unit_ram_1r1w_vl,$(RAM_1R1W_IMAGE))

test-unit_ram_1p_vl:
	$(call vl_exec,$(RAM_1P_IMAGE),$(RAM_SEED),build/unit/ram/1p_vl,)

test-unit_ram_1r1w_sim:
	$(call sim_run,$(RAM_TB_FILES) dv/unit/ram/tb_ram_1r1w.sv,,tb_ram_1r1w,$(RAM_SEED),build/unit/ram/1r1w_sim,)

test-unit_ram_1r1w_vl:
	$(call vl_exec,$(RAM_1R1W_IMAGE),$(RAM_SEED),build/unit/ram/1r1w_vl,)
