# GATE-LEVEL SIGN-OFF
# Outside CI. Every laid-out unit's routed netlist is proved equal to its RTL,
# and the synthesized builds run at gate level from unknown state. The builds
# must be synthesized first (make synth).

GATE_DIR := dv/gate
GATE_BUILD := $(BUILD)/gate
GATE_LAYOUT_DIR ?= $(BUILD)/pnr
GATE_SEED ?= 1

.PHONY: equiv equiv-probe gate-sim gate-xcheck

# EQUIVALENCE OF THE ROUTED UNITS
# The router's netlist of each unit is compared with the RTL, guided by the
# stages of the synthesis run whose netlist the router got.
EQ_UNITS := $(LAYOUT_UNITS)
EQ_SRAM_UNITS := $(filter $(SYNTH_SRAM_UNITS),$(EQ_UNITS))
eq_list = $(call LAYOUT_LIST,$(1))
EQ_TARGETS := $(addprefix equiv-,$(EQ_UNITS))
EQ_BUILD := $(GATE_BUILD)/equiv

.PHONY: $(EQ_TARGETS)

# Every unit runs, then the probe below, and the verdicts are listed whatever
# the outcome.
equiv:
	@status=0; \
	$(SHELL) dv/scripts/run_targets.sh "$(MAKE)" $(EQ_BUILD)/equiv.log $(EQ_TARGETS) equiv-probe || status=1; \
	echo "verdicts:"; \
	for unit in $(EQ_UNITS) probe; do \
	  echo "$$unit: $$(cat $(EQ_BUILD)/$$unit/verdict.txt 2>/dev/null || echo not run)"; \
	done; \
	exit $$status

$(EQ_TARGETS): equiv-%:
	$(call ub_equiv,$(call eq_list,$*),$*,$(GATE_LAYOUT_DIR)/$*/final.v,$(GATE_LAYOUT_DIR)/$*/synth,$(EQ_BUILD)/$*,$(if $(filter $*,$(EQ_SRAM_UNITS)),1,0))

# The check must be able to fail: one NAND2 of a routed unit becomes a NOR2 in
# a copy of its netlist, and only a not-equivalent verdict passes. The unit
# itself must be proved first, so that the planted change is the difference.
EQ_PROBE_UNIT ?= ub_fault_mgr
EQ_PROBE_NETLIST := $(EQ_BUILD)/probe_netlist/$(EQ_PROBE_UNIT).v

equiv-probe: equiv-$(EQ_PROBE_UNIT)
	@test -s $(GATE_LAYOUT_DIR)/$(EQ_PROBE_UNIT)/final.v \
	  || { echo "FAIL: equiv-probe: no netlist $(GATE_LAYOUT_DIR)/$(EQ_PROBE_UNIT)/final.v"; exit 1; }
	@mkdir -p $(dir $(EQ_PROBE_NETLIST))
	@sed '0,/sg13g2_nand2_1 /s//sg13g2_nor2_1 /' $(GATE_LAYOUT_DIR)/$(EQ_PROBE_UNIT)/final.v > $(EQ_PROBE_NETLIST)
	@! cmp -s $(GATE_LAYOUT_DIR)/$(EQ_PROBE_UNIT)/final.v $(EQ_PROBE_NETLIST) \
	  || { echo "FAIL: equiv-probe: no NAND2 to change in $(EQ_PROBE_UNIT)"; exit 1; }
	$(call ub_equiv,$(call eq_list,$(EQ_PROBE_UNIT)),$(EQ_PROBE_UNIT),$(EQ_PROBE_NETLIST),$(GATE_LAYOUT_DIR)/$(EQ_PROBE_UNIT)/synth,$(EQ_BUILD)/probe,0,1)

# GATE-LEVEL TESTS
# Eight tests of the top-level bench run on the synthesized netlist of each build
# with the same checks as in RTL. The latency tests also require the latencies
# that the RTL of the same build measured, so the RTL tests run first. The
# feedforward and pulse latency tests take the latencies of the RTL latency
# test, as they do in RTL.
GATE_SIM_TESTS := latency pll-lock sel-latency ff-latency ff-trigger vs-latency vs-trip pulse-latency
GATE_SIM_BUILDS := small large
GATE_SIM_TARGETS := $(foreach build,$(GATE_SIM_BUILDS),$(foreach test,$(GATE_SIM_TESTS),gate-sim-$(test)-$(build)))
gate_netlist = $(BUILD)/syn/ub_llrf_$(1)/ub_llrf_$(1).v
gate_sim_dir = $(GATE_BUILD)/sim/$(1)

# The RTL test whose figures each gate-level test needs
gate_rtl_latency := latency
gate_rtl_sel-latency := sel-latency
gate_rtl_ff-latency := latency
gate_rtl_vs-latency := vs-latency
gate_rtl_pulse-latency := latency

gate_args_latency = +latency_out=$(call gate_sim_dir,$(1))/latency.txt \
  +expect_latency_iq=$(word 1,$(file < $(call top_latency_file,$(1)))) \
  +expect_latency_ap=$(word 2,$(file < $(call top_latency_file,$(1))))
gate_args_sel-latency = +sel_latency_out=$(call gate_sim_dir,$(1))/sel_latency.txt \
  +expect_latency_sel=$(word 1,$(file < $(call sel_latency_file,$(1))))
gate_args_ff-latency = +latency_iq=$(word 1,$(file < $(call top_latency_file,$(1)))) \
  +latency_ap=$(word 2,$(file < $(call top_latency_file,$(1))))
gate_args_pulse-latency = +latency_iq=$(word 1,$(file < $(call top_latency_file,$(1)))) \
  +latency_ap=$(word 2,$(file < $(call top_latency_file,$(1))))
gate_args_vs-latency = +vs_latency_out=$(call gate_sim_dir,$(1))/vs_latency.txt \
  +expect_latency_iq=$(word 1,$(file < $(call vs_latency_file,$(1)))) \
  +expect_latency_ap=$(word 2,$(file < $(call vs_latency_file,$(1)))) \
  +expect_latency_sel=$(word 3,$(file < $(call vs_latency_file,$(1))))

gate_require_latency = $(call top_require_latency,$(1),$(2))
gate_require_sel-latency = @read -r sel rest < $(call sel_latency_file,$(1)) \
  && [[ "$$sel" =~ ^[0-9]+$$ ]] \
  || { echo "FAIL: $(2): no SEL latency in $(call sel_latency_file,$(1))"; exit 1; }
gate_require_ff-latency = $(call top_require_latency,$(1),$(2))
gate_require_pulse-latency = $(call top_require_latency,$(1),$(2))
gate_require_vs-latency = @read -r iq ap sel rest < $(call vs_latency_file,$(1)) \
  && [[ "$$iq" =~ ^[0-9]+$$ && "$$ap" =~ ^[0-9]+$$ && "$$sel" =~ ^[0-9]+$$ ]] \
  || { echo "FAIL: $(2): no vector-sum latencies in $(call vs_latency_file,$(1))"; exit 1; }

# $(1) test, $(2) build
define gate_sim_rule
.PHONY: gate-sim-$(1)-$(2)
gate-sim-$(1)-$(2): $(TOP_EXPECT) $(if $(gate_rtl_$(1)),test-top-$(gate_rtl_$(1))-$(2))
	$(if $(gate_rtl_$(1)),$$(call gate_require_$(1),$(2),gate-sim-$(1)-$(2)))
	$$(call ub_gate_sim,$(GATE_DIR)/gate_$(2).f,$$(call gate_netlist,$(2)),ub_top_tb,$(GATE_SEED),--timescale 1ns/1ps +test=$(1) $$(call gate_args_$(1),$(2)),$$(call gate_sim_dir,$(2))/$(1).log)
endef

$(foreach build,$(GATE_SIM_BUILDS),$(foreach test,$(GATE_SIM_TESTS),$(eval $(call gate_sim_rule,$(test),$(build)))))

# Every test runs even after one fails, and the RTL tests they need run once.
gate-sim:
	@$(SHELL) dv/scripts/run_targets.sh "$(MAKE)" $(GATE_BUILD)/sim/gate_sim.log $(GATE_SIM_TARGETS)

# RESET RELEASE FROM UNKNOWN STATE
GATE_XCHECK_TARGETS := gate-xcheck-small gate-xcheck-large

.PHONY: $(GATE_XCHECK_TARGETS)

gate-xcheck: $(GATE_XCHECK_TARGETS)

$(GATE_XCHECK_TARGETS): gate-xcheck-%:
	$(call ub_gate_sim,$(GATE_DIR)/xcheck_$*.f,$(call gate_netlist,$*),ub_gate_xcheck_tb,$(GATE_SEED),--timescale 1ns/1ps,$(GATE_BUILD)/xcheck/$*.log)
