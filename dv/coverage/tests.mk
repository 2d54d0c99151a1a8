# Line, branch and cover point coverage
#
# The Verilator variants of the unit and top-level tests run with coverage
# into build/coverage. Each testbench configuration is built once, and every
# test of it runs from that binary with the plusargs its own tests.mk gives.
# The rules are in rules.mk, read by a second make after all the tests.mk
# files, and the compile levels in cxx.mk.

COV_DIR       := build/coverage
COV_RUNS      := $(COV_DIR)/runs
COV_MIN       ?= 90

# Each of the three top-level builds takes COV_TB_JOBS cores and every other
# job one, eight at most with these values while the three build together.
# A top-level build runs on one core while it verilates and while the file
# of its coroutine compiles, so it keeps the second core busy for only part
# of its time. A machine of fewer than eight cores runs two jobs, to leave the proofs
# beside make coverage a share of the cores.
COV_JOBS      ?= $(if $(filter-out 1 2 3 4 5 6 7,$(NPROC)),5,2)
COV_TB_JOBS   ?= 2
COV_UNIT_JOBS ?= 1
COV_SEED      ?= 1
COV_EXCLUDE   := dv/coverage/exclusions.txt
COV_TB_DIR    := $(COV_DIR)/tb_frames
COV_TB_FRAMES := $(COV_TB_DIR)/frames

COV_MAKE = $(MAKE) --no-print-directory -f Makefile -f dv/coverage/rules.mk VL_COVERAGE=1

.PHONY: coverage coverage-report coverage-tb-frames

# Every run, then the report and the thresholds
#
# A run that fails does not stop the others, and the report fails on it.
coverage:
	@mkdir -p $(COV_DIR)
	@rm -rf $(COV_RUNS) $(COV_DIR)/annotated $(COV_DIR)/merged.dat
	@date +%s > $(COV_DIR)/start
	@echo "coverage: started at $$(date -u +%H:%M:%S), $(COV_JOBS) jobs"
	-@$(COV_MAKE) -k -j$(COV_JOBS) coverage-runs
	@$(MAKE) --no-print-directory coverage-report
	@echo "coverage: finished in $$(( $$(date +%s) - $$(cat $(COV_DIR)/start) )) s"

# The headers are measured too, because the slot index function lies in one
# and is compiled into every module that includes it.
coverage-report:
	@python3 dv/coverage/report.py --runs $(COV_RUNS) --out $(COV_DIR) --exclude $(COV_EXCLUDE) \
	    --min $(COV_MIN) --cover dv/coverage/srg_cover.sv --known dv/known_issues.txt \
	    --rtl $(sort $(wildcard rtl/srg_*.v rtl/srg_*.vh)) \
	    --tests $$($(COV_MAKE) -s coverage-list)

# Frame sets of the top-level tests, made by their own rules in this tree
coverage-tb-frames:
	@mkdir -p $(COV_DIR)
	@$(MAKE) --no-print-directory tb-frames TB_DIR=$(COV_TB_DIR) > $(COV_DIR)/tb_frames.log 2>&1 || \
	    { tail -n 30 $(COV_DIR)/tb_frames.log; echo "coverage: frame sets FAILED"; exit 1; }
