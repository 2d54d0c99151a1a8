# Tool settings and run functions

SIM         ?= poppy
VERILATOR   ?= verilator
SLANG       ?= slang
SYNTH       ?= gatesyn
EQUIV       ?= eqcheck
PNR_EXE     ?= $(shell command -v laypnr)

TOOLS_DIR   := $(patsubst %/,%,$(dir $(lastword $(MAKEFILE_LIST))))

# Expand a file list argument
#
# A word ending in .f is an argument file, any other word is passed as it is.
# Paths count from the repository root, where make runs.
tool_files = $(foreach word,$(1),$(if $(filter %.f,$(word)),-f $(word),$(word)))

# Simulator
#
# SIM_RANDOM_INIT names modules whose registers start at random two-state
# values drawn from the test seed. Empty leaves the four-state start at x.
SIM_FLAGS       ?=
SIM_EXTRA_FLAGS ?=
SIM_RANDOM_INIT ?=

sim_random_flags = $(if $(strip $(SIM_RANDOM_INIT)),--two-state=random:$(1) $(foreach module,$(SIM_RANDOM_INIT),--two-state-module $(module)))

# $(call sim_run,FILELIST,CFILES,TOP,SEED,BUILDDIR,PLUSARGS)
sim_run = mkdir -p $(5) && \
	echo "sim_run: $(3) seed $(4)" && \
	$(SIM) sim $(call tool_files,$(1)) $(2) --top $(3) --seed $(4) \
	    $(call sim_random_flags,$(4)) $(SIM_FLAGS) $(SIM_EXTRA_FLAGS) \
	    +seed=$(4) $(6)

# $(call sim_elab,FILELIST,TOP)
#
# Compiles and elaborates without running, to tell a build error apart from
# a failing test.
sim_elab = $(SIM) sim --lint-only $(call tool_files,$(1)) --top $(2) $(SIM_FLAGS)

# Verilator
#
# Registers start at random values drawn from the seed. VL_EXTRA_FLAGS is set
# per test where a testbench needs a warning waived. VL_COVERAGE=1 adds line
# and branch coverage, written to BUILDDIR/coverage.dat.
VL_JOBS         ?= 2
VL_FLAGS        ?= --x-assign unique --x-initial unique -j $(VL_JOBS)
VL_EXTRA_FLAGS  ?=
VL_COVERAGE     ?= 0

vl_coverage_build = $(if $(filter 1,$(VL_COVERAGE)),--coverage-line --coverage-user)
vl_coverage_run   = $(if $(filter 1,$(VL_COVERAGE)),+verilator+coverage+file+$(1)/coverage.dat)

# $(call vl_run,FILELIST,CFILES,TOP,SEED,BUILDDIR,PLUSARGS)
vl_run = mkdir -p $(5) && \
	echo "vl_run: $(3) seed $(4)" && \
	$(VERILATOR) --binary --timing --assert $(VL_FLAGS) $(VL_EXTRA_FLAGS) \
	    $(vl_coverage_build) --top-module $(3) -Mdir $(5)/obj -o V$(3) \
	    $(call tool_files,$(1)) $(abspath $(2)) > $(5)/build.log 2>&1 || \
	    { tail -n 60 $(5)/build.log; exit 1; } ; \
	$(5)/obj/V$(3) +verilator+seed+$(4) +verilator+rand+reset+2 \
	    $(call vl_coverage_run,$(5)) +seed=$(4) $(6)

# Lint with the synthesis tool
#
# Macro models are read as trusted text and kept as black boxes, one module
# a file, named like the file.
#
# $(call syn_lint,FILELIST,TOP,MACRO_MODELS,BUILDDIR)
syn_lint = mkdir -p $(4) && \
	$(SYNTH) lint --top $(2) --rules chip --no-latches --check-all \
	    $(foreach model,$(3),--ours $(model) --blackbox $(basename $(notdir $(model)))) \
	    --lists $(4)/lint_ \
	    $(call tool_files,$(1)) > $(4)/lint.log 2>&1; \
	status=$$?; cat $(4)/lint.log; exit $$status

# Synthesis
#
# The slow corner of ASAP7 with RVT cells, the macros' Liberty files last.
SYN_PLATFORM    ?= $(FLOW_HOME)/platforms/asap7
SYN_LIB_DIR     ?= $(SYN_PLATFORM)/lib/NLDM
SYN_CELL_LIBS   ?= \
	$(SYN_LIB_DIR)/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
	$(SYN_LIB_DIR)/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
	$(SYN_LIB_DIR)/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
	$(SYN_LIB_DIR)/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
	$(SYN_LIB_DIR)/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz
SYN_DONT_USE    ?= *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*
SYN_THREADS     ?= $(shell nproc)

# $(call syn_run,FILELIST,TOP,SDC,MACROS,BUILDDIR)
#
# FILELIST takes sources and .f lists, MACROS the names of the macros whose
# Liberty files are read. Reports and the netlist go to BUILDDIR.
syn_run = mkdir -p $(5) && \
	echo "syn_run: $(2) into $(5)" && \
	SYN_TOP='$(2)' SYN_FILES='$(1)' SYN_SDC='$(3)' \
	SYN_LIBS='$(SYN_CELL_LIBS) $(foreach macro,$(4),$(SYN_LIB_DIR)/$(macro).lib)' \
	SYN_DONT_USE='$(SYN_DONT_USE)' SYN_THREADS='$(SYN_THREADS)' SYN_OUT='$(5)' \
	$(SYNTH) $(TOOLS_DIR)/synth.tcl > $(5)/synth.log 2>&1; \
	status=$$?; tail -n 40 $(5)/synth.log; exit $$status
