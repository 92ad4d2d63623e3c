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

# The hold tests run after the latency test of their build and take the latencies it
# measured. A missing or unreadable figure fails the test.
top_measured = +latency_iq=$$(word 1,$$(file < $(call top_latency_file,$(1)))) \
  +latency_ap=$$(word 2,$$(file < $(call top_latency_file,$(1))))
top_require_latency = @read -r iq ap rest < $(call top_latency_file,$(1)) \
  && [[ "$$iq" =~ ^[0-9]+$$ && "$$ap" =~ ^[0-9]+$$ ]] \
  || { echo "FAIL: $(2): no I/Q and A/P latency in $(call top_latency_file,$(1))"; exit 1; }

top_hold_tests := hold-iq hold-ap
top_args_hold-iq_small = $(call top_measured,small)
top_args_hold-iq_large = $(call top_measured,large)
top_args_hold-ap_small = $(call top_measured,small)
top_args_hold-ap_large = $(call top_measured,large)

define top_test_rule
.PHONY: test-top-$(1)-$(2)
test-top-$(1)-$(2): $(TOP_EXPECT) $(if $(filter $(1),$(top_hold_tests)),test-top-latency-$(2))
	$(if $(filter latency,$(1)),@rm -f $(call top_latency_file,$(2)))
	$(if $(filter $(1),$(top_hold_tests)),$$(call top_require_latency,$(2),test-top-$(1)-$(2)))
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

# LINE AND BRANCH COVERAGE
# Outside CI. The small build's bench and the unit benches are built in Verilator with line
# coverage, which also marks each arm of an if, a case or a conditional. The report counts
# the files under rtl/ only, and every exclusion in dv/coverage/exclusions.txt has its reason.
COVERAGE_BUILD := $(BUILD)/coverage
COVERAGE_TOP := $(COVERAGE_BUILD)/verilator-small/ub_top_tb
COVERAGE_TESTS ?= $(TOP_NAMES) $(TOP_NAMES_SMALL)
COVERAGE_TARGET := 90
# The bench's generated C++ is large, so it is split into many files and compiled without
# optimisation on every core. Optimisation does not change what is counted.
COVERAGE_JOBS ?= $(shell nproc)
VERILATOR_COVERAGE ?= verilator_coverage
COVERAGE_SOURCES := $(wildcard rtl/*.sv rtl/*.f rtl/include/*.svh dv/tb/*.sv dv/tb/*.svh \
  $(TOP_DIR)/*.sv $(TOP_DIR)/*.svh $(TOP_DIR)/*.f)
.PHONY: coverage

$(COVERAGE_TOP): $(TOP_EXPECT) $(COVERAGE_SOURCES)
	@mkdir -p $(@D)
	@echo "verilator ub_top_tb with coverage -> $(@D)/build.log"
	@$(VERILATOR) --binary --timing --assert -O2 -j $(COVERAGE_JOBS) --timescale 1ns/1ps \
	  -Wno-fatal -Wno-lint -Wno-style -Wno-TIMESCALEMOD --coverage-line \
	  --output-split-cfuncs 2000 -MAKEFLAGS OPT_FAST=-O0 \
	  --Mdir $(@D) --top-module ub_top_tb -F $(TOP_DIR)/top_small.f -o ub_top_tb \
	  > $(@D)/build.log 2>&1 || { tail -n 30 $(@D)/build.log; echo "FAIL: coverage build"; exit 1; }

coverage: $(COVERAGE_TOP)
	@status=0; \
	$(PYTHON) dv/coverage/run_coverage.py --build $(COVERAGE_BUILD) --top-binary $(COVERAGE_TOP) \
	  --tests "$(COVERAGE_TESTS)" --verilator $(VERILATOR) || status=1; \
	$(VERILATOR_COVERAGE) --write $(COVERAGE_BUILD)/merged.dat $$(cat $(COVERAGE_BUILD)/runs.txt) \
	  || { echo "FAIL: coverage merge"; exit 1; }; \
	$(PYTHON) dv/coverage/coverage_report.py $(COVERAGE_BUILD)/merged.dat --root . \
	  --exclusions dv/coverage/exclusions.txt --target $(COVERAGE_TARGET) \
	  --report $(COVERAGE_BUILD)/report.txt || status=1; \
	exit $$status
