# Gate-level tests of the reduced build, not run in CI
#
# The top-level testbench runs on a netlist in place of the RTL, without the
# checkers bound to RTL internals. The port checker and the scoreboard stay.
# Every register and memory starts unknown. gls-known runs the reset test
# with srg_gls_known_chk, which fails the run if a control output is unknown
# in any cycle with rst_n high.
#
# The exchange code tests lose srg_xcode_chk and srg_xcode_ref_chk here, since
# both bind to signals inside the units. A wrong code on gates therefore
# fails only where it changes a decoded bit or a status word.

GLS_DIR      := build/gls
GLS_NETLIST  ?= $(PNR_DIR)/synth/$(TOP).v
GLS_SEED     ?= 1

# 1 where the netlist keeps srg_loop as a module, so the testbench can time
# the passes at its ports. gls-xcode_abort needs it.
GLS_UNITS    ?= 1

GLS_FILES     = dv/gls/gls.f $(RAM_MODEL_LIST)
GLS_DEFINES   = $(if $(filter 1,$(GLS_UNITS)),+define+SRG_GLS_UNITS)
GLS_XCODE_TESTS := xcode_saturated xcode_ties xcode_windows xcode_cancel xcode_pilot xcode_abort
GLS_PSK8_TESTS  := psk8_shapes psk8_rails
GLS_TESTS    := smoke reset short pilot_modes $(GLS_XCODE_TESTS) $(GLS_PSK8_TESTS)
GLS_KNOWN_FILES := dv/gls/srg_gls_known_chk.sv dv/gls/srg_gls_known_bind.sv

.PHONY: $(addprefix gls-,$(GLS_TESTS)) gls-known gls-random gls-xcode gls-psk8

# Stage the netlist with its top renamed, for the shell of srg_top
#
# $(call gls_stage,NETLIST,BUILDDIR)
gls_stage = mkdir -p $(2) && \
	test -f $(1) || { echo "gls: no netlist $(1)"; exit 1; } ; \
	echo "gls: netlist $(1), $$(stat -c %y $(1) | cut -d. -f1)" && \
	sed -E 's/^(\s*module\s+)$(TOP)(\s*\()/\1$(TOP)_gates\2/' $(1) > $(2)/netlist.v && \
	test $$(grep -cE '^\s*module\s+$(TOP)_gates\s*\(' $(2)/netlist.v) -eq 1 || \
	    { echo "gls: no module $(TOP) in $(1)"; exit 1; }

define gls_test
gls-$(1): tb-frames
	@echo "gls-$(1): running on $$(GLS_NETLIST)"
	@$$(call gls_stage,$$(GLS_NETLIST),$$(GLS_DIR)/$(1))
	$$(call gls_run,$$(GLS_FILES) $$(GLS_DEFINES) $$(GLS_DIR)/$(1)/netlist.v,$$(TB_CFILES),tb,$$(GLS_SEED),$$(GLS_DIR)/$(1), \
	    +test=$(1) +frames=$$(TB_FRAMES) +cases=$$(TB_CASES) +max_cycles=$$(TB_CYCLES_$(1)))
endef

$(foreach t,$(GLS_TESTS),$(eval $(call gls_test,$(t))))

gls-known: tb-frames
	@echo "gls-known: reset test on $(GLS_NETLIST), control outputs known after reset"
	@$(call gls_stage,$(GLS_NETLIST),$(GLS_DIR)/known)
	$(call gls_run,$(GLS_FILES) $(GLS_KNOWN_FILES) $(GLS_DEFINES) $(GLS_DIR)/known/netlist.v,$(TB_CFILES),tb,$(GLS_SEED),$(GLS_DIR)/known, \
	    +test=reset +frames=$(TB_FRAMES) +cases=$(TB_CASES) +max_cycles=$(TB_CYCLES_reset))

# Random traffic with the seed of the reduced RTL run in the test list
gls-random: tb-frames
	@echo "gls-random: seed 11 on $(GLS_NETLIST)"
	@$(call gls_stage,$(GLS_NETLIST),$(GLS_DIR)/random)
	$(call gls_run,$(GLS_FILES) $(GLS_DEFINES) $(GLS_DIR)/random/netlist.v,$(TB_CFILES),tb,11,$(GLS_DIR)/random,$(tb_random_args))

# Every 8PSK test of the netlist
gls-psk8: $(addprefix gls-,$(GLS_PSK8_TESTS))

# Every exchange code test
gls-xcode: $(addprefix gls-,$(GLS_XCODE_TESTS))
