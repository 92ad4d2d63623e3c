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

# Verilator build of the bench. Its tasks are compiled once as functions instead of inlined
# at every call, which takes the generated C++ from about 60 MB to 16 MB and Verilator from
# over five minutes to seconds. IMPURE only says that those tasks use the bench's variables.
VERILATOR_SIM_OPTIONS := --timing --assert -O2 --timescale 1ns/1ps -Wno-fatal -Wno-lint -Wno-style \
  -Wno-TIMESCALEMOD
VERILATOR_NO_INLINE := -fno-inline-funcs -Wno-IMPURE
TOP_VERILATOR_OPTIONS := $(VERILATOR_SIM_OPTIONS) $(VERILATOR_NO_INLINE)
TOP_VERILATOR := $(addprefix top-verilator-,$(TOP_BUILDS))
TOP_VERILATOR_FLAGS ?=
.PHONY: $(TOP_VERILATOR)

$(TOP_VERILATOR): top-verilator-%: $(TOP_EXPECT)
	@mkdir -p $(TOP_BUILD)/verilator-$*
	$(VERILATOR) --binary $(TOP_VERILATOR_OPTIONS) -j 2 $(TOP_VERILATOR_FLAGS) \
	  --Mdir $(TOP_BUILD)/verilator-$* --top-module ub_top_tb -F $(TOP_DIR)/top_$*.f -o ub_top_tb

# LINE AND BRANCH COVERAGE
# One Verilator build of the small-build bench, with line coverage and the cover points,
# runs every small-build top-level test through the test's own target, and the unit benches
# listed in dv/coverage/run_units.py add theirs. The report counts the files under rtl/,
# gives every exclusion of dv/coverage/exclusions.txt with its reason, and fails on a cover
# point of the test plan that no run reached.
COVERAGE_BUILD := $(BUILD)/coverage
COVERAGE_TOP_DIR := $(COVERAGE_BUILD)/verilator-small
COVERAGE_TOP := $(COVERAGE_TOP_DIR)/ub_top_tb
COVERAGE_RUNS := $(COVERAGE_BUILD)/runs
COVERAGE_UNITS := $(COVERAGE_BUILD)/units/runs.txt
COVERAGE_TESTS = $(filter %-small,$(TOP_TESTS))
COVERAGE_DATA = $(patsubst test-top-%-small,$(COVERAGE_RUNS)/top/small/%.dat,$(COVERAGE_TESTS))
COVERAGE_TARGET := 90
COVERAGE_PLAN := doc/test_plan.rst
COVERAGE_JOBS ?= $(shell nproc)
VERILATOR_COVERAGE ?= verilator_coverage
COVERAGE_OPTIONS := $(VERILATOR_SIM_OPTIONS) --coverage-line --coverage-user dv/coverage/testbench.vlt
COVERAGE_TOP_OPTIONS := $(COVERAGE_OPTIONS) $(VERILATOR_NO_INLINE) --output-split-cfuncs 2000
# Every build would spend about 15 s of CPU on Verilator's run-time library, so it is compiled
# once in the bench's folder and the unit builds copy it when their flags match.
COVERAGE_RUNTIME := $(COVERAGE_TOP_DIR)/runtime.done
# Light optimisation of the run-time code pays for itself in the runs (a dropout test takes
# 82 s at -O0 and 12 s at -O1), and the code that runs once at start-up gets none.
COVERAGE_COMPILE := OPT_FAST=-O1 OPT_SLOW=-O0
COVERAGE_SOURCES := $(wildcard rtl/*.sv rtl/*.f rtl/include/*.svh dv/tb/*.sv dv/tb/*.svh \
  $(TOP_DIR)/*.sv $(TOP_DIR)/*.svh $(TOP_DIR)/*.f) dv/coverage/testbench.vlt
.PHONY: coverage coverage-report coverage-top coverage-units

# Without a job count of its own, make coverage compiles and runs on every core.
coverage:
	+@$(MAKE) --no-print-directory $(if $(filter -j%,$(MAKEFLAGS)),,-j$(COVERAGE_JOBS)) coverage-report

$(COVERAGE_TOP_DIR)/Vub_top_tb.mk: $(TOP_EXPECT) $(COVERAGE_SOURCES)
	@mkdir -p $(@D)
	@echo "verilator ub_top_tb with coverage -> $(@D)/verilate.log"
	@$(VERILATOR) --cc --exe --main $(COVERAGE_TOP_OPTIONS) --Mdir $(@D) --top-module ub_top_tb \
	  -F $(TOP_DIR)/top_small.f -o ub_top_tb > $(@D)/verilate.log 2>&1 \
	  || { tail -n 30 $(@D)/verilate.log; echo "FAIL: coverage build of ub_top_tb"; exit 1; }

$(COVERAGE_RUNTIME): $(COVERAGE_TOP_DIR)/Vub_top_tb.mk dv/coverage/runtime.mk
	+@$(MAKE) -C $(@D) -f Vub_top_tb.mk -f $(CURDIR)/dv/coverage/runtime.mk $(COVERAGE_COMPILE) \
	  coverage-runtime > $(@D)/runtime.log 2>&1 \
	  || { tail -n 30 $(@D)/runtime.log; echo "FAIL: Verilator run-time library"; exit 1; }
	@touch $@

$(COVERAGE_TOP): $(COVERAGE_RUNTIME)
	@echo "compile ub_top_tb with coverage -> $(@D)/compile.log"
	+@$(MAKE) -C $(@D) -f Vub_top_tb.mk $(COVERAGE_COMPILE) > $(@D)/compile.log 2>&1 \
	  || { tail -n 30 $(@D)/compile.log; echo "FAIL: C++ compile of ub_top_tb"; exit 1; }

# The top-level tests run under make with the coverage build standing in for the simulator,
# so each test keeps its own arguments, prerequisites and order.
coverage-top: $(COVERAGE_TOP)
	@rm -rf $(COVERAGE_RUNS)
	+@$(SHELL) dv/scripts/run_targets.sh "$(MAKE) BUILD=$(COVERAGE_RUNS) COVERAGE_BINARY=$(COVERAGE_TOP)" \
	  $(COVERAGE_BUILD)/top.log $(COVERAGE_TESTS)

$(COVERAGE_UNITS): $(COVERAGE_SOURCES) $(wildcard dv/unit/*/*.sv dv/unit/*/*.svh dv/unit/*/*.f dv/unit/*/*.py \
  dv/tests/cases/ctrl_unit.* dv/formal/rational/*.sv) dv/coverage/run_units.py $(COVERAGE_RUNTIME)
	@mkdir -p $(@D)
	@echo "unit benches with coverage -> $(@D)"
	+@$(PYTHON) dv/coverage/run_units.py --build $(@D) --list $@ --verilator $(VERILATOR) \
	  --options "$(COVERAGE_OPTIONS)" --no-inline "$(VERILATOR_NO_INLINE)" --make "$(MAKE)" \
	  --compile-options "$(COVERAGE_COMPILE)" --runtime $(COVERAGE_TOP_DIR)/Vub_top_tb.mk \
	  --jobs $(or $(patsubst -j%,%,$(filter -j%,$(MAKEFLAGS))),$(COVERAGE_JOBS)) --timeout $(UB_SIM_TIMEOUT)

coverage-units: $(COVERAGE_UNITS)

# The merge skips lines it cannot read, so every file is checked before it.
coverage-report: coverage-top $(COVERAGE_UNITS)
	@for data in $(COVERAGE_DATA) $$(cat $(COVERAGE_UNITS)); do \
	  test -s $$data || { echo "FAIL: no coverage data in $$data"; exit 1; }; \
	  ! LC_ALL=C grep -qvE "^(#.*|C '.*' [0-9]+)$$" $$data || { echo "FAIL: unreadable line in $$data"; exit 1; }; \
	done
	@$(VERILATOR_COVERAGE) --write $(COVERAGE_BUILD)/merged.dat $(COVERAGE_DATA) $$(cat $(COVERAGE_UNITS)) \
	  || { echo "FAIL: coverage merge"; exit 1; }
	@$(PYTHON) dv/coverage/coverage_report.py $(COVERAGE_BUILD)/merged.dat --root . \
	  --exclusions dv/coverage/exclusions.txt --target $(COVERAGE_TARGET) --plan $(COVERAGE_PLAN) \
	  --tests "$(COVERAGE_TESTS:test-top-%-small=%)" --units "$$(cat $(COVERAGE_UNITS))" \
	  --report $(COVERAGE_BUILD)/report.txt

# Inside the coverage runs, a top-level test runs on the coverage build of the bench. Options
# other than plusargs and the simulator's time scale cannot reach a built model, so they fail.
ifdef COVERAGE_BINARY
define ub_sim
	@mkdir -p $(dir $(5))
	@test "$(1) $(2)" = "$(TOP_DIR)/top_small.f ub_top_tb" \
	  || { echo "FAIL: $(2) seed $(3): no coverage build of $(1)"; exit 1; }
	@test -z "$(strip $(filter-out +% $(TOP_SIM_ARGS),$(4)))" \
	  || { echo "FAIL: $(2) seed $(3): the coverage build cannot take $(filter-out +% $(TOP_SIM_ARGS),$(4))"; exit 1; }
	@rm -f $(basename $(5)).dat
	@echo "coverage run $(2) seed $(3) -> $(5)"
	@timeout $(UB_SIM_TIMEOUT) $(COVERAGE_BINARY) +verilator+seed+$(3) +verilator+rand+reset+2 \
	  +verilator+coverage+file+$(basename $(5)).dat $(filter +%,$(4)) > $(5) 2>&1 \
	  || { status=$$?; tail -n 40 $(5); rm -f $(basename $(5)).dat; echo "FAIL: $(2) seed $(3) (exit $$status)"; exit 1; }
	@grep -v '^- ' $(5) | tail -n 1 | grep -qx "TEST PASSED" \
	  || { tail -n 40 $(5); rm -f $(basename $(5)).dat; echo "FAIL: $(2) seed $(3) ended without its pass line"; exit 1; }
endef
endif
