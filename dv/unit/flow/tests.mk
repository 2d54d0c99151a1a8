# Frame flow unit tests
#
# One testbench drives ingress, loop and egress together, with stand-ins for
# the registers, the estimator, the equalizer, the decoder and the decision
# memory. The test name selects the scenario.

FLOW_SEED      ?= 1
FLOW_FILES     := dv/unit/flow/flow.f
FLOW_VL_FLAGS  := -Wno-WIDTHEXPAND -Wno-WIDTHTRUNC
FLOW_SIM_TESTS := pairing reject snapshot loop copy abort abort_hold flush reset random preamble psk8
FLOW_VL_TESTS  := random abort reset preamble psk8

TESTS += $(addprefix flow-,$(subst _,-,$(FLOW_SIM_TESTS)))
TESTS += flow-copy-reduced flow-random-reduced flow-preamble-reduced flow-psk8-reduced
TESTS += $(addprefix flow-vl-,$(FLOW_VL_TESTS))

.PHONY: $(addprefix test-flow-,$(subst _,-,$(FLOW_SIM_TESTS)))
.PHONY: test-flow-copy-reduced test-flow-random-reduced test-flow-preamble-reduced test-flow-psk8-reduced
.PHONY: $(addprefix test-flow-vl-,$(FLOW_VL_TESTS))

define flow_sim_rule
test-flow-$(subst _,-,$(1)):
	$$(call sim_run,$$(FLOW_FILES),,tb_flow,$$(FLOW_SEED),build/unit/flow/$(1),+test=$(1))
endef

# One Verilator image, which every Verilator test runs with its own plusargs
FLOW_VL_IMAGE := $(call vl_image,$(FLOW_FILES),,tb_flow,build/unit/flow/vl,$(FLOW_VL_FLAGS))

$(call test_image,$(addprefix flow-vl-,$(FLOW_VL_TESTS)),$(FLOW_VL_IMAGE))

define flow_vl_rule
test-flow-vl-$(1):
	$$(call vl_exec,$$(FLOW_VL_IMAGE),$$(FLOW_SEED),build/unit/flow/vl_$(1),+test=$(1))
endef

$(foreach test,$(FLOW_SIM_TESTS),$(eval $(call flow_sim_rule,$(test))))
$(foreach test,$(FLOW_VL_TESTS),$(eval $(call flow_vl_rule,$(test))))

test-flow-copy-reduced:
	$(call sim_run,+define+SRG_REDUCED $(FLOW_FILES),,tb_flow,$(FLOW_SEED),build/unit/flow/copy_reduced,+test=copy)

test-flow-random-reduced:
	$(call sim_run,+define+SRG_REDUCED $(FLOW_FILES),,tb_flow,$(FLOW_SEED),build/unit/flow/random_reduced,+test=random)

test-flow-preamble-reduced:
	$(call sim_run,+define+SRG_REDUCED $(FLOW_FILES),,tb_flow,$(FLOW_SEED),build/unit/flow/preamble_reduced,+test=preamble)

test-flow-psk8-reduced:
	$(call sim_run,+define+SRG_REDUCED $(FLOW_FILES),,tb_flow,$(FLOW_SEED),build/unit/flow/psk8_reduced,+test=psk8)
