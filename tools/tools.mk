# Tool settings and run functions

SIM         ?= poppy
VERILATOR   ?= verilator
SLANG       ?= slang
SYNTH       ?= gatesyn
EQUIV       ?= eqcheck
PNR_EXE     ?= $(shell command -v laypnr)

# Layout tool settings for the flow
#
# The hook after detail routing repairs setup and hold on extracted wires,
# which the flow does not do by itself.
PNR_FLOW_VARS ?= POST_DETAIL_ROUTE_TCL=$(abspath $(TOOLS_DIR))/pnr_route.tcl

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
# SIM_STOP_AT_ERROR=1 ends a run at its first error. The run still exits 1,
# and a run without errors goes on to its end as before.
SIM_FLAGS         ?=
SIM_EXTRA_FLAGS   ?=
SIM_RANDOM_INIT   ?=
SIM_STOP_AT_ERROR ?= 0

sim_random_flags = $(if $(strip $(SIM_RANDOM_INIT)),--two-state=random:$(1) $(foreach module,$(SIM_RANDOM_INIT),--two-state-module $(module)))
sim_stop_flags   = $(if $(filter 1,$(SIM_STOP_AT_ERROR)),--stop-after-errors 1)

# $(call sim_run,FILELIST,CFILES,TOP,SEED,BUILDDIR,PLUSARGS)
sim_run = mkdir -p $(5) && \
	echo "sim_run: $(3) seed $(4)" && \
	$(SIM) sim $(call tool_files,$(1)) $(2) --top $(3) --seed $(4) \
	    $(call sim_random_flags,$(4)) $(sim_stop_flags) $(SIM_FLAGS) $(SIM_EXTRA_FLAGS) \
	    +seed=$(4) $(6)

# $(call sim_elab,FILELIST,TOP)
#
# Compiles and elaborates without running, to tell a build error apart from
# a failing test.
sim_elab = $(SIM) sim --lint-only $(call tool_files,$(1)) --top $(2) $(SIM_FLAGS)

# Verilator
#
# Registers start at random values drawn from the seed. An option that one
# testbench needs, such as a waived warning, goes in the FLAGS of its image
# (vl_image below). VL_COVERAGE=1 adds line and branch coverage, written to
# coverage.dat in the folder of the run.
#
# The C++ is compiled without optimization unless an image sets its own
# level. The top-level testbench puts every test that a build compiles into
# one coroutine, of some 150,000 lines before the tap estimation tests and
# about 367,000 lines now with every test (455,000 with coverage), which took
# over 20 minutes to compile at the default -Os even at the smaller size.
# Tasks cannot be kept out of it, because the simulator refuses a task that
# is not inlined when it reads the testbench's own variables, so each
# Verilator build of the testbench compiles only the tests that it runs
# (dv/tb/tests.mk and dv/coverage/rules.mk).
VL_JOBS         ?= 2
VL_OPT          ?= -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0"

# Optimization of a small image whose runs are long. The evaluation code,
# the C sources and the run-time library are built at -O1, and the code that
# runs once at the start at -O0.
VL_OPT_RUN      ?= -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1"
VL_FLAGS        ?= --x-assign unique --x-initial unique -j $(VL_JOBS) $(VL_OPT)
VL_EXTRA_FLAGS  ?=
VL_COVERAGE     ?= 0

vl_coverage_build = $(if $(filter 1,$(VL_COVERAGE)),--coverage-line --coverage-user)
vl_coverage_run   = $(if $(filter 1,$(VL_COVERAGE)),+verilator+coverage+file+$(1)/coverage.dat)

# $(call vl_run,FILELIST,CFILES,TOP,SEED,BUILDDIR,PLUSARGS)
#
# One build and one run in a single recipe, kept for quick runs by hand, with
# the command line of vl_image and the run of vl_exec. The tests of make test
# use vl_image and vl_exec below.
vl_run = mkdir -p $(5) && \
	echo "vl_run: $(3) seed $(4)" && \
	$(call vl_command,$(1),$(2),$(3),$(5)) > $(5)/build.log 2>&1 || \
	    { tail -n 60 $(5)/build.log; exit 1; } ; \
	$(call vl_exec,$(5)/obj/V$(3),$(4),$(5),$(6))

# Verilator images as make targets
#
# $(call vl_image,FILELIST,CFILES,TOP,BUILDDIR,FLAGS,OPT) defines the rule of
# the image BUILDDIR/obj/VTOP and expands to its path, so the runs that share
# an image name it as a prerequisite and make builds it once. FLAGS are more
# Verilator options of this image, in place of a target-specific
# VL_EXTRA_FLAGS, which would not reach the image. OPT, where given, takes the
# place of VL_OPT for this image. The path is also added to VL_IMAGES.
#
# After the link, tools/vl_keep.sh deletes the objects, precompiled headers
# and generated C++, which take 150 to 280 MB an image, and writes the
# image's sources and headers to BUILDDIR/image.d for the rebuild check. The command line goes
# to BUILDDIR/image.cmd, and a different command at the next make rebuilds the
# image. A failed build leaves neither file, so the next make builds again.
VL_IMAGES :=

.PHONY: vl-image-changed

vl_command = $(strip $(VERILATOR) --binary --timing --assert \
	$(if $(6),$(subst $(VL_OPT),$(6),$(VL_FLAGS)),$(VL_FLAGS)) $(VL_EXTRA_FLAGS) $(5) \
	$(vl_coverage_build) --top-module $(3) -Mdir $(4)/obj -o V$(3) \
	$(call tool_files,$(1)) $(abspath $(2)))

# Two strings differ, as a non-empty result
vl_differ = $(subst $(1),,$(2))$(subst $(2),,$(1))

# $(call vl_image_rule,FILELIST,CFILES,TOP,BUILDDIR,COMMAND)
define vl_image_rule
VL_IMAGES += $(4)/obj/V$(3)
vl_command_$(4) := $(5)
$(4)/obj/V$(3): $(filter-out +% -%,$(1)) $(2) $(if $(call vl_differ,$(strip $(file <$(4)/image.cmd)),$(5)),vl-image-changed)
	@mkdir -p $(4) && rm -f $(4)/image.cmd $(4)/image.d
	@echo "vl_image: $(3) into $(4)"
	@$$(vl_command_$(4)) > $(4)/build.log 2>&1 || { tail -n 60 $(4)/build.log; echo "vl_image: $(3) FAILED, see $(4)/build.log"; exit 1; }
	@$(TOOLS_DIR)/vl_keep.sh $(4)/obj V$(3) $(4)/image.d
	@printf '%s\n' '$$(vl_command_$(4))' > $(4)/image.cmd.next && mv $(4)/image.cmd.next $(4)/image.cmd
	@echo "vl_image: $(3) built, $$$$(du -sh $(4) | cut -f1) kept"
-include $(4)/image.d
endef

vl_image = $(eval $(call vl_image_rule,$(1),$(2),$(3),$(4),$(call vl_command,$(1),$(2),$(3),$(4),$(5),$(6))))$(4)/obj/V$(3)

# $(call vl_exec,IMAGE,SEED,RUNDIR,PLUSARGS)
#
# Runs the image with the seed. RUNDIR takes the coverage file.
vl_exec = mkdir -p $(3) && \
	echo "vl_exec: $(notdir $(1)) seed $(2)" && \
	$(1) +verilator+seed+$(2) +verilator+rand+reset+2 \
	    $(call vl_coverage_run,$(3)) +seed=$(2) $(4)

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

# Units that synthesis keeps as modules of their own, for the check unit by
# unit. Empty flattens the whole design.
SYN_KEEP        ?=

# Units of the area report. They stay modules of their own, but constants
# still pass into them, unlike under SYN_KEEP. Empty leaves them flattened.
SYN_AREA_UNITS  ?=

# File of named path groups, whose worst paths syn_run reports. Empty asks
# for none.
SYN_PATH_GROUPS ?=

# $(call syn_run,FILELIST,TOP,SDC,MACROS,BUILDDIR)
#
# FILELIST takes sources and .f lists, MACROS the names of the macros whose
# Liberty files are read. Reports and the netlist go to BUILDDIR. SYN_STAGES
# names a folder for the stage files, the hints of the equivalence check.
# tools/syn_report.py then writes the area of each kept unit to units.txt
# and the worst path of the design and of each group to path_groups.txt, and
# fails the run on a report or group section that is missing or unreadable.
syn_run = mkdir -p $(5) && \
	echo "syn_run: $(2) into $(5)" && \
	SYN_TOP='$(2)' SYN_FILES='$(1)' SYN_SDC='$(3)' \
	SYN_LIBS='$(SYN_CELL_LIBS) $(foreach macro,$(4),$(SYN_LIB_DIR)/$(macro).lib)' \
	SYN_DONT_USE='$(SYN_DONT_USE)' SYN_THREADS='$(SYN_THREADS)' SYN_OUT='$(5)' \
	SYN_STAGES='$(SYN_STAGES)' SYN_KEEP='$(SYN_KEEP)' \
	SYN_AREA_UNITS='$(SYN_AREA_UNITS)' SYN_PATH_GROUPS='$(SYN_PATH_GROUPS)' \
	$(SYNTH) $(TOOLS_DIR)/synth.tcl > $(5)/synth.log 2>&1; \
	status=$$?; tail -n 40 $(5)/synth.log; test $$status -eq 0 || exit $$status; \
	python3 $(TOOLS_DIR)/syn_report.py $(5) --groups '$(SYN_PATH_GROUPS)' \
	    --units '$(SYN_KEEP) $(SYN_AREA_UNITS)'

# Equivalence check
#
# The checker proves NETLIST equal to a flat reference written from
# FILELIST, with the macros of MACROS compared at their pins and the stage
# files of synthesis as hints. It refuses inputs in its working folder and
# paths through links, so the inputs are copied to BUILDDIR/in and it runs in
# BUILDDIR. Only exit 0 is a pass. The job file, report and log stay in
# BUILDDIR.
EQ_THREADS      ?= 6
EQ_WALL_S       ?= 3600

# Read an x of the reference as a value that the netlist may choose
#
# Under free, the netlist must agree whatever an x of the reference holds.
# The RTL no longer reads past the end of its three-entry arrays, so free
# passes. Where ref_findings.txt lists kind x, undriven, full_case or
# parallel_case, dont_care may be needed; the pass line of the report then
# names it.
EQ_GOLDEN_X     ?= free

eq_empty :=
eq_space := $(eq_empty) $(eq_empty)
eq_comma := ,
eq_list   = $(subst $(eq_space),$(eq_comma)$(eq_space),$(strip $(foreach word,$(1),'$(word)')))

# Parts shared by the job files
#
# $(call eq_libs,MACROS) lists the cell and macro Liberty files, eq_job_limits
# writes the threads, budget and report lines that close every job file, and
# $(call eq_job_exec,BUILDDIR,NAME) runs the checker there and passes on its
# exit code.
eq_libs       = $(call eq_list,$(SYN_CELL_LIBS) $(foreach macro,$(1),$(SYN_LIB_DIR)/$(macro).lib))
eq_job_limits = echo "threads: $(EQ_THREADS)"; \
	  echo "budget_wall_s: $(EQ_WALL_S)"; \
	  echo "report_json: report.json"; \
	  echo "log_file: eqcheck.log";
eq_job_exec   = cd $(1) && $(EQUIV) --config job.yaml > run.log 2>&1; \
	status=$$?; tail -n 30 run.log; echo "$(2): exit $$status"; exit $$status

# $(call eq_run,FILELIST,TOP,NETLIST,MACROS,STAGES,BUILDDIR)
eq_run = rm -rf $(6)/in && mkdir -p $(6)/in && \
	echo "eq_run: $(3) against $(2)" && \
	$(SYNTH) ref --top $(2) \
	    $(foreach macro,$(4),--lib $(SYN_LIB_DIR)/$(macro).lib) \
	    --findings $(6)/in/ref_findings.txt -o $(6)/in/ref.v \
	    $(call tool_files,$(1)) > $(6)/ref.log 2>&1 || \
	    { tail -n 40 $(6)/ref.log; exit 4; } ; \
	cp $(3) $(6)/in/net.v && cp -r $(5) $(6)/in/stages && \
	touch $(6)/in/ref.v.boxes && \
	{ echo "input_paths:"; \
	  echo "  - ['in/ref.v', 'in/ref.v.boxes']"; \
	  echo "  - ['in/net.v', 'in/ref.v.boxes']"; \
	  echo "verilog_design1_top: '$(2)'"; \
	  echo "verilog_design2_top: '$(2)'"; \
	  echo "liberty_files: [$(call eq_libs,$(4))]"; \
	  echo "mode: replace"; \
	  echo "golden_x: $(EQ_GOLDEN_X)"; \
	  echo "coarse_cells: true"; \
	  echo "clock: ['clk']"; \
	  echo "hints: ['in/stages']"; \
	  $(eq_job_limits) } > $(6)/job.yaml && \
	$(call eq_job_exec,$(6),eq_run)

# Equivalence check unit by unit
#
# NETLIST keeps the units of UNITS as modules of their own (synthesis with
# SYN_KEEP set to the same list). Each unit is proved in a job of its own,
# with the other units as black boxes on both sides, and the glue between
# them in one more job. The verdicts, times and cell counts go to
# BUILDDIR/summary.txt. EQ_ONLY names units to run alone. EQ_JOBS checks
# run at a time, each on EQ_THREADS threads.
EQ_ONLY         ?=
EQ_JOBS         ?= 3

# $(call eq_units,FILELIST,TOP,NETLIST,MACROS,UNITS,BUILDDIR)
eq_units = echo "eq_units: $(3) against $(2), unit by unit" && \
	SYNTH='$(SYNTH)' EQUIV='$(EQUIV)' EQ_FILES='$(1)' EQ_LIBS='$(SYN_CELL_LIBS)' \
	EQ_MACRO_LIBS='$(foreach macro,$(4),$(SYN_LIB_DIR)/$(macro).lib)' \
	EQ_GOLDEN_X='$(EQ_GOLDEN_X)' EQ_THREADS='$(EQ_THREADS)' EQ_WALL_S='$(EQ_WALL_S)' \
	EQ_JOBS='$(EQ_JOBS)' EQ_ONLY='$(EQ_ONLY)' $(TOOLS_DIR)/eq_units.sh $(2) $(3) $(6) $(5)

# Gate-level simulation
#
# The netlist runs on the kit's cell models with their specify blocks off,
# so it has no delays and starts from unknown values like the RTL.
GLS_CELL_MODELS ?= $(sort $(wildcard $(SYN_PLATFORM)/verilog/stdcell/asap7sc7p5t_*_RVT_*.v)) \
	$(SYN_PLATFORM)/verilog/stdcell/empty.v
GLS_THREADS     ?= 3

# $(call gls_run,FILELIST,CFILES,TOP,SEED,BUILDDIR,PLUSARGS)
gls_run = mkdir -p $(5) && \
	echo "gls_run: $(3) seed $(4), netlist on $(words $(GLS_CELL_MODELS)) cell model files" && \
	$(SIM) sim $(call tool_files,$(1)) $(GLS_CELL_MODELS) $(2) --top $(3) --seed $(4) \
	    -nospecify --threads $(GLS_THREADS) $(SIM_FLAGS) +seed=$(4) $(6)

# Equivalence of two netlists
#
# Proves that layout changed no function: CANDIDATE (the routed netlist)
# against GOLDEN (the netlist that the flow was given), register by
# register, since the layout keeps register names. The fill and tap cells
# are not in the routed netlist, and the macros are compared at their pins.
#
# $(call eq_netlists,GOLDEN,CANDIDATE,TOP,MACROS,BUILDDIR)
eq_netlists = rm -rf $(5)/in && mkdir -p $(5)/in && \
	echo "eq_netlists: $(2) against $(1)" && \
	cp $(1) $(5)/in/golden.v && cp $(2) $(5)/in/net.v && \
	{ echo "input_paths:"; \
	  echo "  - ['in/golden.v']"; \
	  echo "  - ['in/net.v']"; \
	  echo "verilog_design1_top: '$(3)'"; \
	  echo "verilog_design2_top: '$(3)'"; \
	  echo "liberty_files: [$(call eq_libs,$(4))]"; \
	  echo "mode: strict"; \
	  echo "clock: ['clk']"; \
	  $(eq_job_limits) } > $(5)/job.yaml && \
	$(call eq_job_exec,$(5),eq_netlists)
