# Formal proofs
#
# Every dv/formal/*/NAME.sby is a proof named NAME. Its default tasks run one
# after another, each in build/formal/NAME/TASK, and a task counts only when
# SymbiYosys reports PASS. FORMAL_TIMEOUT bounds each task in seconds, and a
# task that runs out of time fails. FORMAL_JOBS tasks run at once.

FORMAL_DIR     := build/formal
FORMAL_SBY     := $(sort $(wildcard dv/formal/*/*.sby))
FORMAL_NAMES   := $(basename $(notdir $(FORMAL_SBY)))
FORMAL_TIMEOUT ?= 1800

# Three tasks run at once on a machine of eight cores or more and two on a
# smaller one. In CI the proofs share the cores with make coverage, and the
# longest task must finish within FORMAL_TIMEOUT on a machine of two cores
# too.
FORMAL_JOBS    ?= $(if $(filter-out 1 2 3 4 5 6 7,$(NPROC)),3,2)

# Tasks that make formal starts first, longest first, so that no long task
# is left to run alone at the end. The other tasks follow in proof and task
# order.
FORMAL_FIRST   := hazard.owed modulo.local_psk8_m1 modulo.local_psk8_m2 \
                  modulo.state_psk8_m1 modulo.state_psk8_m2 hazard.cover \
                  modulo.fold_psk8_m2 modulo.fold_psk8_m1 flow.joint_cover_twice

.PHONY: formal formal-hazard-mutant $(addprefix formal-,$(FORMAL_NAMES)) $(addprefix formal-run-,$(FORMAL_NAMES))

formal:
	@mkdir -p $(FORMAL_DIR)
	@rm -f $(FORMAL_DIR)/*/*.result
	@echo "formal: $(words $(FORMAL_NAMES)) proofs: $(FORMAL_NAMES)"
	-@$(MAKE) --no-print-directory -k -j$(FORMAL_JOBS) \
	    $(addprefix formal-task-,$(foreach task,$(FORMAL_FIRST),$(filter $(task),$(FORMAL_TASKS)))) \
	    $(addprefix formal-run-,$(FORMAL_NAMES))
	@echo "formal: summary"
	@status=0; \
	for sby in $(FORMAL_SBY); do \
	    name=$$(basename $$sby .sby); \
	    tasks=$$(cd $$(dirname $$sby) && sby --dumpdefaults $$(basename $$sby)); \
	    for task in $${tasks:-$$name}; do \
	        result=$(FORMAL_DIR)/$$name/$$task.result; \
	        if [ ! -f $$result ]; then \
	            echo "  $$name/$$task: no result, FAIL"; status=1; continue; \
	        fi; \
	        line=$$(cat $$result); echo "  $$line"; \
	        case "$$line" in *" PASS "*) ;; *) status=1 ;; esac; \
	    done; \
	done; \
	if [ $$status -ne 0 ]; then echo "formal: FAILED"; exit 1; fi; \
	echo "formal: all proofs pass"

# $(call formal_task,SBY,NAME,TASK[,EXPECTED])
#
# Runs one task and writes its line (name, engine, depth or induction,
# result, time) to build/formal/NAME/TASK.result. The task succeeds when
# the result is EXPECTED, PASS unless given.
formal_task = \
	work=$(CURDIR)/$(FORMAL_DIR)/$(2)/$(3); \
	mkdir -p $(FORMAL_DIR)/$(2); \
	echo "formal $(2)/$(3): started"; \
	start=$$(date +%s); \
	( cd $(dir $(1)) && timeout $(FORMAL_TIMEOUT) sby -f -d $$work $(notdir $(1)) \
	    $(if $(filter $(2),$(3)),,$(3)) ) > $(FORMAL_DIR)/$(2)/$(3).log 2>&1; \
	code=$$?; \
	seconds=$$(( $$(date +%s) - start )); \
	result=$$(awk 'NR == 1 { print $$1 }' $$work/status 2> /dev/null); \
	if [ $$code -eq 124 ]; then result=TIMEOUT; fi; \
	if [ -z "$$result" ]; then result=ERROR; fi; \
	if [ "$$result" = PASS ] && [ $$code -ne 0 ]; then result=ERROR; fi; \
	config=$$work/config.sby; \
	engine=$$(awk '/^\[/ { section = $$0; next } section == "[engines]" && NF { print; exit }' $$config 2> /dev/null); \
	mode=$$(awk '/^\[/ { section = $$0; next } section == "[options]" && $$1 == "mode" { print $$2 }' $$config 2> /dev/null); \
	depth=$$(awk '/^\[/ { section = $$0; next } section == "[options]" && $$1 == "depth" { print $$2 }' $$config 2> /dev/null); \
	case "$$mode" in \
	    prove) case "$$engine" in smtbmc*) bound="induction, k=$${depth:-20}" ;; *) bound=induction ;; esac ;; \
	    bmc) bound="depth $${depth:-20}" ;; \
	    cover) bound="cover, depth $${depth:-20}" ;; \
	    *) bound="mode $${mode:-unknown}" ;; \
	esac; \
	line="$(2)/$(3): $${engine:-no engine}, $$bound, $$result $$seconds s"; \
	echo "$$line" > $(FORMAL_DIR)/$(2)/$(3).result; \
	echo "formal $$line"; \
	if [ "$$result" != $(or $(4),PASS) ]; then \
	    echo "formal $(2)/$(3): expected $(or $(4),PASS), see $(FORMAL_DIR)/$(2)/$(3).log"; \
	    tail -n 20 $(FORMAL_DIR)/$(2)/$(3).log; \
	fi; \
	[ "$$result" = $(or $(4),PASS) ]

# Default tasks of each proof as NAME.TASK, or NAME.NAME for a proof without
# tasks. They are read only for a formal goal, to keep other goals quick.
ifneq ($(filter formal formal-%,$(MAKECMDGOALS)),)
formal_defaults = $(or $(shell cd $(dir $(1)) && sby --dumpdefaults $(notdir $(1))),$(2))
FORMAL_TASKS := $(foreach sby,$(FORMAL_SBY),$(addprefix $(basename $(notdir $(sby))).,$(call formal_defaults,$(sby),$(basename $(notdir $(sby))))))
endif

# One rule a task, and one a proof that runs its default tasks, FORMAL_JOBS
# at once. The formal target calls formal-run-NAME, so it runs the same way
# where another fragment also defines formal-NAME.
define formal_task_rule
.PHONY: formal-task-$(2).$(3)
formal-task-$(2).$(3):
	@( $$(call formal_task,$(1),$(2),$(3)) )
endef

define formal_rules
formal-$(2):
	@$$(MAKE) --no-print-directory -j$$(FORMAL_JOBS) formal-run-$(2)

formal-run-$(2): $$(addprefix formal-task-,$$(filter $(2).%,$$(FORMAL_TASKS)))
endef

$(foreach sby,$(FORMAL_SBY),$(eval $(call formal_rules,$(sby),$(basename $(notdir $(sby))))))
$(foreach sby,$(FORMAL_SBY), \
    $(foreach task,$(patsubst $(basename $(notdir $(sby))).%,%,$(filter $(basename $(notdir $(sby))).%,$(FORMAL_TASKS))), \
        $(eval $(call formal_task_rule,$(sby),$(basename $(notdir $(sby))),$(task)))))

# Hazard proof against a planted bug
#
# A deliberate test bug: a copy of the scheduler in the build folder never
# stalls on the scoreboard. The proof must fail on it with a counterexample.
HAZARD_MUTANT_DIR := $(FORMAL_DIR)/hazard-mutant

formal-hazard-mutant:
	@mkdir -p $(HAZARD_MUTANT_DIR)
	@sed 's/^\( *assign stall_sb *= *\)sb_reg\[head_addr\];/\11'"'"'b0;/' rtl/srg_ldpc_sched.v \
	    > $(HAZARD_MUTANT_DIR)/srg_ldpc_sched.v
	@if cmp -s rtl/srg_ldpc_sched.v $(HAZARD_MUTANT_DIR)/srg_ldpc_sched.v; then \
	    echo "formal hazard-mutant: the stall line was not found, no mutant"; exit 1; \
	fi
	@echo "formal hazard-mutant: scoreboard stall removed in $(HAZARD_MUTANT_DIR)/srg_ldpc_sched.v"
	@( $(call formal_task,dv/formal/hazard/hazard.sby,hazard-mutant,mutant,FAIL) )
