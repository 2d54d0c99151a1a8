# Srirangam-FTN build, test and implementation targets

NPROC       := $(shell nproc)
RESULTS_DIR := build/results

TESTS :=

# Files that several tests share, such as the frame builder and the frames.
# They are made once before the tests run in parallel, so no two tests build
# the same file at the same time.
TEST_PREP :=

# Verilator images that make test starts ahead of the tests, longest build
# first. The other images of VL_IMAGES follow them.
TEST_IMAGES :=

# $(call test_image,TESTS,IMAGE) makes a Verilator image a prerequisite of the
# tests that run it and of their result targets
test_image = $(eval $(addprefix test-,$(1)) $(addprefix result-,$(1)): $(2))

include tools/tools.mk
-include $(wildcard dv/*/tests.mk)
-include $(wildcard dv/unit/*/tests.mk)

# Shipped builds
FULL_LIST      := rtl/srg_full.f
REDUCED_LIST   := rtl/srg_reduced.f
RAM_MODEL_LIST := rtl/srg_ram_models.f
RAM_MODELS     := $(shell cat $(RAM_MODEL_LIST))
RAM_MACROS     := $(basename $(notdir $(RAM_MODELS)))
TOP            := srg_top

LINT_DIR    := build/lint
VL_WAIVERS  := rtl/lint/verilator.vlt
SLANG_WAIVERS := rtl/lint/slang.f

.PHONY: help check-tools format lint lint-full lint-reduced sram test elab synth pnr mutants mutant-build

help:
	@echo "Targets:"
	@echo "  lint      formatter check of the RTL, Verilator -Wall and slang on the full and reduced builds, and sram"
	@echo "  sram      SRAM bits of the full size against the specification's limit,"
	@echo "            or of the reduced build with SRAM_BUILD=reduced"
	@echo "  test      run every test in TESTS, results in $(RESULTS_DIR)"
	@echo "  test-NAME run one test"
	@echo "  elab      synthesis lint of $(TOP) with chip rules, no latches"
	@echo "  mutants   run the enabled rows of dv/mutants/mutants.tsv"
	@echo "  synth     full-size synthesis at the slow corner, reports in build/synth"
	@echo "  synth-acs the recursions alone at full size with the mode as an input, paths in build/synth_acs"
	@echo "  pnr       reduced build through the layout flow (syn/config.mk) and the"
	@echo "            equivalence check of the routed netlist, results in build/pnr"
	@echo "  pnr-eq    equivalence of the synthesized netlist with the RTL and of the"
	@echo "            routed netlist with the synthesized one (pnr-eq-synth, pnr-eq-layout)"
	@echo "  gls-smoke, gls-reset, gls-short, gls-pilot_modes  top-level tests on the synthesized"
	@echo "            reduced netlist"
	@echo "  gls-random  random traffic, seed 11, on the same netlist"
	@echo "  gls-xcode_saturated, gls-xcode_ties, gls-xcode_windows, gls-xcode_cancel,"
	@echo "  gls-xcode_pilot, gls-xcode_abort  exchange code tests on the same netlist"
	@echo "  gls-xcode all six of them"
	@echo "  gls-known control outputs known after reset, on the same netlist"
	@echo "  check-tools  report the tools that the targets need"
	@echo "Tests: $(TESTS)"

# Tool check for CI
check-tools:
	@for tool in $(SIM) $(VERILATOR) $(SLANG) $(SYNTH) $(VERIBLE_FORMAT) verilator_coverage sby eqy yosys gcc python3; do \
	    command -v $$tool > /dev/null || { echo "missing tool: $$tool"; exit 1; }; \
	    echo "found $$(command -v $$tool)"; \
	done

# Lint
lint: format lint-full lint-reduced sram

# Check the RTL modules against the formatter. The include files are tables
# of defines aligned by hand, which the formatter would unalign, so they are
# left out.
VERIBLE_FORMAT ?= verible-verilog-format
FORMAT_FLAGS   := --indentation_spaces=4 --column_limit=100
FORMAT_FILES   := $(wildcard rtl/*.v rtl/ram/*.v)

format:
	@echo "format: $(words $(FORMAT_FILES)) RTL files"
	@$(VERIBLE_FORMAT) --verify --inplace $(FORMAT_FLAGS) $(FORMAT_FILES) || \
	    { echo "format: FAILED, run $(VERIBLE_FORMAT) --inplace $(FORMAT_FLAGS) on the files above"; exit 1; }
	@echo "format: clean"

lint-full lint-reduced: lint-%:
	@mkdir -p $(LINT_DIR)
	@echo "lint $*: Verilator"
	@$(VERILATOR) --lint-only -Wall --top-module $(TOP) $(VL_WAIVERS) \
	    -f rtl/srg_$*.f -f $(RAM_MODEL_LIST) > $(LINT_DIR)/verilator_$*.log 2>&1; \
	    verilator_status=$$?; cat $(LINT_DIR)/verilator_$*.log; \
	echo "lint $*: slang"; \
	$(SLANG) -Wextra -Werror -f $(SLANG_WAIVERS) --top $(TOP) \
	    -f rtl/srg_$*.f -f $(RAM_MODEL_LIST) > $(LINT_DIR)/slang_$*.log 2>&1; \
	    slang_status=$$?; cat $(LINT_DIR)/slang_$*.log; \
	if [ $$verilator_status -ne 0 ] || [ $$slang_status -ne 0 ]; then \
	    echo "lint $*: FAILED (Verilator $$verilator_status, slang $$slang_status)"; exit 1; \
	fi; \
	echo "lint $*: clean"

# SRAM count
#
# Adds up depth times width of every RAM wrapper in the elaborated design.
# The specification's limit of 1.5 Mbit, read as 1,500,000 bits as in the
# README, holds at the full size only, so SRAM_BUILD=reduced prints the count
# without a check.
SRAM_BUILD    ?= full
SRAM_WRAPPERS := srg_ram_1p srg_ram_1r1w
SRAM_LIMIT    := 1500000

sram:
	@echo "sram: $(SRAM_BUILD) build"
	@dv/sram_bits --wrappers $(SRAM_WRAPPERS) --macros $(RAM_MACROS) \
	    $(if $(filter full,$(SRAM_BUILD)),--limit $(SRAM_LIMIT)) -- \
	    $(SLANG) --top $(TOP) -f rtl/srg_$(SRAM_BUILD).f -f $(RAM_MODEL_LIST)

# Tests
#
# Each test writes its log and a pass or fail mark. The summary decides the
# exit status, so a failing test does not stop the others. A Verilator image
# is a prerequisite of the result targets of its runs, so an image that does
# not build leaves those runs without a mark, which the summary counts as a
# failure, and its build log is named in the output of make.
test:
	@mkdir -p $(RESULTS_DIR)
	@rm -f $(RESULTS_DIR)/*.result $(RESULTS_DIR)/*.log
	$(if $(strip $(TEST_PREP)),@echo "preparing shared test inputs: $(TEST_PREP)")
	$(if $(strip $(TEST_PREP)),@$(MAKE) --no-print-directory $(TEST_PREP))
	@echo "running $(words $(TESTS)) tests and $(words $(sort $(VL_IMAGES))) Verilator builds on $(NPROC) jobs"
	$(if $(TESTS),-@$(MAKE) --no-print-directory -k -j$(NPROC) $(TEST_IMAGES) $(VL_IMAGES) $(addprefix result-,$(TESTS)))
	@dv/summarize $(RESULTS_DIR) dv/known_issues.txt $(TESTS)

result-%:
	@mkdir -p $(RESULTS_DIR)
	@echo "$*: started"
	@start=$$(date +%s); \
	if $(MAKE) --no-print-directory test-$* > $(RESULTS_DIR)/$*.log 2>&1; then \
	    echo pass > $(RESULTS_DIR)/$*.result; \
	    echo "$*: pass ($$(( $$(date +%s) - start )) s)"; \
	else \
	    echo fail > $(RESULTS_DIR)/$*.result; \
	    echo "$*: FAIL ($$(( $$(date +%s) - start )) s), see $(RESULTS_DIR)/$*.log"; \
	    exit 1; \
	fi

# Synthesis lint
elab:
	@echo "elab: $(TOP), chip rules, no latches"
	$(call syn_lint,$(FULL_LIST),$(TOP),$(RAM_MODELS),build/elab)
	@echo "elab: clean"

# Synthesis, not run in CI
#
# The worst path of each group of syn/path_groups.txt is reported. Set
# SYN_AREA_UNITS to the units whose area you want listed.
synth: SYN_PATH_GROUPS = syn/path_groups.txt
synth:
	$(call syn_run,$(FULL_LIST),$(TOP),syn/srg.sdc,$(RAM_MACROS),build/synth)

# Synthesis of the recursions alone, not run in CI
#
# Each recursion is synthesized alone at the full size, with the mode as a
# real input and the port budgets of the chip. The worst path of each group
# of syn/acs_UNIT_paths.txt goes to build/synth_acs/UNIT/path_groups.txt.
ACS_SYN_DIR := build/synth_acs

.PHONY: synth-acs synth-acs-fwd synth-acs-bwd

synth-acs: synth-acs-fwd synth-acs-bwd

synth-acs-fwd synth-acs-bwd: SYN_PATH_GROUPS = syn/acs_$*_paths.txt
synth-acs-fwd synth-acs-bwd: synth-acs-%:
	$(call syn_run,$(FULL_LIST),srg_acs_$*,syn/srg.sdc,$(RAM_MACROS),$(ACS_SYN_DIR)/$*)

# Layout of the reduced build, not run in CI
#
# The flow starts from our own netlist and SDC, staged as its synthesis
# results. The -o options keep make from staging them again, so a second
# call such as `make pnr-layout PNR_STEP=route` goes on from the last step.
PNR_DIR     := build/pnr
PNR_CORES   ?= 6
PNR_STEP    ?= finish
PNR_RESULTS := $(CURDIR)/$(PNR_DIR)/results/asap7/srg_reduced/base
PNR_FLOW     = $(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/syn/config.mk \
    WORK_HOME=$(CURDIR)/$(PNR_DIR) \
    SYNTH_NETLIST_FILES=$(CURDIR)/$(PNR_DIR)/synth/$(TOP).v \
    OPENROAD_EXE=$(PNR_EXE) NUM_CORES=$(PNR_CORES) $(PNR_FLOW_VARS) \
    -o $(PNR_RESULTS)/1_2_yosys.v -o $(PNR_RESULTS)/1_2_yosys.sdc

.PHONY: pnr-synth pnr-layout pnr-eq

pnr: pnr-synth
	@start=$$(date +%s); \
	$(MAKE) --no-print-directory pnr-layout; status=$$?; \
	echo "pnr: layout took $$(( $$(date +%s) - start )) s"; \
	test $$status -eq 0 || exit $$status; \
	start=$$(date +%s); \
	$(MAKE) --no-print-directory pnr-eq; status=$$?; \
	echo "pnr: equivalence check took $$(( $$(date +%s) - start )) s, exit $$status"; exit $$status

# Units that synthesis keeps as modules, for the equivalence check unit by unit
PNR_UNITS   := srg_regs srg_ingress srg_pilot srg_loop srg_egress srg_bcjr_ctl srg_cancel srg_bmu_pipe \
               srg_acs_fwd srg_acs_bwd srg_llr srg_ileave srg_ldpc_sched srg_ldpc_dp

pnr-synth: SYN_THREADS = $(PNR_CORES)
pnr-synth: SYN_STAGES = $(PNR_DIR)/synth/stages
pnr-synth: SYN_KEEP = $(PNR_UNITS)
pnr-synth:
	$(call syn_run,$(REDUCED_LIST),$(TOP),syn/srg.sdc,$(RAM_MACROS),$(PNR_DIR)/synth)
	rm -rf $(addprefix $(PNR_DIR)/,results logs objects reports)
	mkdir -p $(PNR_RESULTS)
	cp $(PNR_DIR)/synth/$(TOP).v $(PNR_RESULTS)/1_2_yosys.v
	cp syn/pnr.sdc $(PNR_RESULTS)/1_2_yosys.sdc

# The flow keeps the log of its final report even when the report fails the
# step, and would then skip the report on the next call, so the log is
# removed first and every call that reaches the end gives the verdict again.
pnr-layout:
	rm -f $(PNR_DIR)/logs/asap7/srg_reduced/base/6_report.log
	$(PNR_FLOW) $(PNR_STEP)

# Equivalence of the layout with the RTL, macros at their pins
#
# pnr-eq proves it in two steps: the synthesized netlist against the RTL,
# and the routed netlist against the synthesized one. The first step is one
# job over the whole netlist with the stage files of synthesis as hints, or
# one job a unit when PNR_EQ_UNITS names units. The job of srg_cancel alone
# found no answer in 37 minutes, because synthesis rebuilds its sum of 33
# terms and a unit job takes no hints, so the whole netlist is the default.
PNR_EQ_UNITS   ?=
PNR_EQ_DIR     := $(PNR_DIR)/eq
PNR_EQ_GOLDEN  ?= $(PNR_DIR)/synth/$(TOP).v
PNR_EQ_STAGES  ?= $(PNR_DIR)/synth/stages
PNR_EQ_NETLIST ?= $(PNR_RESULTS)/6_final.v

.PHONY: pnr-eq-synth pnr-eq-layout

pnr-eq:
	@status=0; \
	$(MAKE) --no-print-directory pnr-eq-synth || status=1; \
	$(MAKE) --no-print-directory pnr-eq-layout || status=1; \
	echo "pnr-eq: $$(test $$status -eq 0 && echo passed || echo FAILED)"; exit $$status

pnr-eq-synth: EQ_JOBS = $(PNR_CORES)
pnr-eq-synth: EQ_THREADS = $(if $(strip $(PNR_EQ_UNITS)),1,$(PNR_CORES))
pnr-eq-synth:
	$(if $(strip $(PNR_EQ_UNITS)), \
	    $(call eq_units,$(REDUCED_LIST),$(TOP),$(PNR_EQ_GOLDEN),$(RAM_MACROS),$(PNR_EQ_UNITS),$(PNR_EQ_DIR)/synth), \
	    $(call eq_run,$(REDUCED_LIST),$(TOP),$(PNR_EQ_GOLDEN),$(RAM_MACROS),$(PNR_EQ_STAGES),$(PNR_EQ_DIR)/synth))

pnr-eq-layout: EQ_THREADS = $(PNR_CORES)
pnr-eq-layout:
	$(call eq_netlists,$(PNR_EQ_GOLDEN),$(PNR_EQ_NETLIST),$(TOP),$(RAM_MACROS),$(PNR_EQ_DIR)/layout)

# Mutants
#
# MUTANT_ROWS names rows to run alone (m075 m076), in place of every row of
# the enabled units.
MUTANT_ROWS ?=

mutants:
	dv/mutants/run $(MUTANT_ROWS)

# Build check of one unit for the mutant runner, errors only
UNIT       ?=
UNIT_FILES  = +incdir+rtl $(RAM_MODEL_LIST) \
              $(filter-out $(TOP_FILE),$(wildcard rtl/srg_*.v))
TOP_FILE   := rtl/srg_top.v

mutant-build:
	@test -n "$(UNIT)" || { echo "mutant-build needs UNIT=module"; exit 1; }
	$(VERILATOR) --lint-only -Wno-fatal -Wno-lint -Wno-style --top-module $(UNIT) $(call tool_files,$(UNIT_FILES))
	$(call sim_elab,$(UNIT_FILES),$(UNIT))
