include dv/model/model.mk

TOP_DIR := dv/top
TOP_BUILD := $(BUILD)/top
TOP_NAMES := apb apb-random overrange ratio-refuse latency hold-iq hold-ap mode-switch limit-change ramp ref-sweep pll-lock rotator word-overflow \
  trip trip-rearm trip-commit trip-mode
TOP_BUILDS := small large
# Test groups add to TOP_NAMES (both builds) or TOP_NAMES_SMALL (small build only).
TOP_NAMES_SMALL :=
include $(sort $(wildcard $(TOP_DIR)/tests_*.mk))
TOP_SEED ?= 1
TOP_SIM_ARGS := --timescale 1ns/1ps
TOP_EXPECT := $(MODEL_BUILD)/top_expect.svh

# The large build compares its latencies with those the small build measured.
top_latency_file = $(TOP_BUILD)/$(1)/latency.txt
top_args_latency_small = +latency_out=$(call top_latency_file,small)
top_args_latency_large = +latency_out=$(call top_latency_file,large) \
  +expect_latency_iq=$$(word 1,$$(file < $(call top_latency_file,small))) \
  +expect_latency_ap=$$(word 2,$$(file < $(call top_latency_file,small)))

# The hold tests take the latencies measured by the latency test of their build.
top_measured = $$(if $$(wildcard $(call top_latency_file,$(1))),+latency_iq=$$(word 1,$$(file < $(call top_latency_file,$(1)))) +latency_ap=$$(word 2,$$(file < $(call top_latency_file,$(1)))))
top_args_hold-iq_small = $(call top_measured,small)
top_args_hold-iq_large = $(call top_measured,large)
top_args_hold-ap_small = $(call top_measured,small)
top_args_hold-ap_large = $(call top_measured,large)

define top_test_rule
.PHONY: test-top-$(1)-$(2)
test-top-$(1)-$(2): $(TOP_EXPECT)
	$$(call ub_sim,$(TOP_DIR)/top_$(2).f,ub_top_tb,$(TOP_SEED),$(TOP_SIM_ARGS) +test=$(1) $(top_args_$(1)_$(2)),$(TOP_BUILD)/$(2)/$(1).log)
TOP_TESTS += test-top-$(1)-$(2)
endef

$(foreach build,$(TOP_BUILDS),$(foreach name,$(TOP_NAMES),$(eval $(call top_test_rule,$(name),$(build)))))
$(foreach name,$(TOP_NAMES_SMALL),$(eval $(call top_test_rule,$(name),small)))

test-top-latency-large: test-top-latency-small

# Verilator build of the bench, for line and branch coverage (TOP_VERILATOR_FLAGS=--coverage)
TOP_VERILATOR := $(addprefix top-verilator-,$(TOP_BUILDS))
TOP_VERILATOR_FLAGS ?=
.PHONY: $(TOP_VERILATOR)

$(TOP_VERILATOR): top-verilator-%: $(TOP_EXPECT)
	@mkdir -p $(TOP_BUILD)/verilator-$*
	$(VERILATOR) --binary --timing --assert -O2 -j 2 --timescale 1ns/1ps \
	  -Wno-fatal -Wno-WIDTHEXPAND -Wno-WIDTHTRUNC -Wno-TIMESCALEMOD $(TOP_VERILATOR_FLAGS) \
	  --Mdir $(TOP_BUILD)/verilator-$* --top-module ub_top_tb -F $(TOP_DIR)/top_$*.f -o ub_top_tb
