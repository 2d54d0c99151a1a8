# Compile levels of a coverage build
#
# The make of each coverage build reads this file after the makefile that
# Verilator wrote, so the levels below replace those of verilated.mk.
# COV_CXX_FAST, from the make command line, is the level of the evaluation
# code and of the C models. The constructors, the coverage tables and the
# runtime library stay at -O0.
OPT_FAST   := $(or $(COV_CXX_FAST),-O0)
OPT_SLOW   := -O0
OPT_GLOBAL := -O0

# Find the files that hold the testbench coroutine
#
# Verilator writes the testbench's initial block, with every test of the
# build, as one coroutine of tens of thousands of lines. The optimizer takes
# about five times longer on it than at -O0, and a run spends well under 1%
# of its time there, so a compiled file (a group of generated files or a
# single one) that defines a coroutine of more than 10,000 lines stays at
# -O0. It takes the precompiled header of the cold code, which is built at
# -O0, because GCC ignores a header built at another level. The short
# coroutines of the fork branches and of the other initial blocks take the
# fast level. A build at -O0 throughout skips the search.
COV_CXX_COROUTINE_OBJS := $(if $(filter-out -O0,$(OPT_FAST)),$(shell for group in $(VM_CLASSES_FAST); do \
    if sed -n 's/^.include "\(.*\)"$$/\1/p' $$group.cpp | xargs awk '/^VlCoroutine [^;]*{$$/ { start = FNR } \
    /^}$$/ && start { if (FNR - start > 10000) found = 1; start = 0 } END { exit !found }' $$group.cpp; then \
    echo $$group.o; fi; done))

ifneq ($(COV_CXX_COROUTINE_OBJS),)
$(COV_CXX_COROUTINE_OBJS): private OPT_FAST := -O0
$(COV_CXX_COROUTINE_OBJS): private VK_PCH_I_FAST := $(VK_PCH_I_SLOW)
$(COV_CXX_COROUTINE_OBJS): $(VK_PCH_H).slow.gch
endif

# Archive the runtime library
#
# The build of dv/coverage/srg_cov_runtime.sv makes this goal, and every other
# coverage build links the archive in place of its own runtime objects.
.PHONY: coverage-runtime
coverage-runtime: $(VK_GLOBAL_OBJS)
	rm -f libverilated_cov.a
	$(AR) rcs libverilated_cov.a $^

# Start the coroutine first
#
# Its file is the longest to compile, so it opens the goal and one job
# compiles it while the others take the rest.
.DEFAULT_GOAL := coverage-image

.PHONY: coverage-image
coverage-image: $(COV_CXX_COROUTINE_OBJS) default

$(info coverage: compiled at -O0 for the coroutine: $(or $(COV_CXX_COROUTINE_OBJS),none))
