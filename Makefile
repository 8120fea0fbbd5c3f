SHELL := /bin/bash
.SHELLFLAGS := -eu -o pipefail -c
.DEFAULT_GOAL := ci

RTL ?= rtl
BUILD ?= build
JOBS ?= $(shell nproc)
LIST ?=
TEST ?=

OPEN_TOOLS := verilator verilator_coverage slang python3 shuf yosys cmp cc c++
include tools/flow.mk
include mk/formal.mk
include mk/coverage.mk
include mk/pnr.mk
include mk/gatesim.mk

# VERILATOR VERSION
# An older Verilator further down PATH would lint and measure coverage
# differently, so tools-check refuses one below the tools notes' version.
VERILATOR_VERSION := 5.052

.PHONY: verilator-version-check
tools-check: verilator-version-check

verilator-version-check:
	@for tool in verilator verilator_coverage; do \
	  found=$$($$tool --version 2>/dev/null | awk '$$1 == "Verilator" { print $$2 }'); \
	  printf '%s\n' $(VERILATOR_VERSION) "$${found:-0}" | sort -V -C \
	    || { echo "error: $$tool is version $${found:-unknown} ($$(command -v $$tool || echo not on PATH)), $(VERILATOR_VERSION) or later is needed" >&2; exit 1; }; \
	done

# SHIPPED BUILDS
BUILDS := large small
PARAMS_large := NUM_CORES=128 NUM_PLANES=8 NUM_SENSORS=64
PARAMS_small := NUM_CORES=16 NUM_PLANES=2 NUM_SENSORS=8

# LINT
# A clean run leaves only each tool's closing report (and slang's list of
# top units), so any other line, or a missing report, fails the step even
# on exit 0.
LINT_EXTRA = grep -q -v -E '^- (V e r i l a t i o n   R e p o r t|Verilator): ' $(1)
LINT_REPORT = grep -q '^- V e r i l a t i o n   R e p o r t' $(1)
SLANG_CLEAN = Build succeeded: 0 errors, 0 warnings
SLANG_EXTRA = grep -q -v -x -E 'Top level design units:|    kpu_top|$(SLANG_CLEAN)|' $(1)
SLANG_REPORT = grep -q -x '$(SLANG_CLEAN)' $(1)
VERILATOR_LINT = verilator --lint-only -Wall --top-module kpu_top \
  $(addprefix -G,$(1)) $(RTL)/lint/verilator.vlt -F $(RTL)/macros/macros_sim.f -F $(RTL)/kpu.f
SLANG_LINT = slang --top kpu_top -Wextra -Wunused -Werror \
  $(addprefix -G ,$(1)) -F $(RTL)/lint/slang.f -F $(RTL)/macros/macros_sim.f -F $(RTL)/kpu.f

.PHONY: ci lint test release elab synth mutants formal pnr gatesim coverage clean
.PHONY: $(addprefix lint-,$(BUILDS)) $(addprefix elab-,$(BUILDS))

# CI
# Two lanes run side by side, each target of a lane after the other. The
# proofs start beside the tests, so the brake proof ends while they run.
# The simulations run at a lower priority to keep each proof inside its own
# time-out when the cores are shared. Each line of the second lane begins
# with its target's name in brackets. That lane starts in a subshell,
# because a plain background command would ignore an interrupt.
#
# The coverage model compiles beside the tests at the lowest priority, so it
# takes only the cores that the tests and proofs leave idle. Coverage waits
# for it and then finds the model built.
CI_SIMULATION := coverage mutants
CI_BESIDE := formal elab lint

ci:
	@($(MAKE) --no-print-directory $(addprefix ci-beside-,$(CI_BESIDE))) & beside=$$!; \
	(nice -n 19 $(MAKE) --no-print-directory ci-beside-coverage-model) & model=$$!; \
	trap 'kill $$beside $$model 2>/dev/null' INT TERM; \
	status=0; \
	nice -n 10 $(MAKE) --no-print-directory test || status=1; \
	wait $$model || status=1; \
	nice -n 10 $(MAKE) --no-print-directory $(CI_SIMULATION) || status=1; \
	wait $$beside || status=1; \
	exit $$status

ci-beside-%:
	@$(MAKE) --no-print-directory $* 2>&1 | sed -u 's/^/[$*] /'

lint: $(addprefix lint-,$(BUILDS))

$(addprefix lint-,$(BUILDS)): lint-%: tools-check
	@mkdir -p $(BUILD)/lint
	@echo "lint $*: Verilator"
	@$(call VERILATOR_LINT,$(PARAMS_$*)) > $(BUILD)/lint/$*-verilator.log 2>&1 \
	  && $(call LINT_REPORT,$(BUILD)/lint/$*-verilator.log) \
	  && ! $(call LINT_EXTRA,$(BUILD)/lint/$*-verilator.log) \
	  || { cat $(BUILD)/lint/$*-verilator.log; echo "lint $*: Verilator FAILED (log $(BUILD)/lint/$*-verilator.log)"; exit 1; }
	@echo "lint $*: slang"
	@$(call SLANG_LINT,$(PARAMS_$*)) > $(BUILD)/lint/$*-slang.log 2>&1 \
	  && $(call SLANG_REPORT,$(BUILD)/lint/$*-slang.log) \
	  && ! $(call SLANG_EXTRA,$(BUILD)/lint/$*-slang.log) \
	  || { cat $(BUILD)/lint/$*-slang.log; echo "lint $*: slang FAILED (log $(BUILD)/lint/$*-slang.log)"; exit 1; }

# SIMULATION
test: tools-check
	python3 dv/run_tests.py --jobs $(JOBS) --rtl $(RTL) --out $(BUILD)/tests \
	  $(if $(LIST),--list $(LIST)) $(if $(TEST),--test $(TEST))

# Longer test conditions and coverage of every entry on both builds, outside ci
RELEASE_LISTS := burst_large chip_seeds random_seeds hold_large

release: tools-check
	python3 dv/run_tests.py --jobs $(JOBS) --rtl $(RTL) --out $(BUILD)/release \
	  --list $(addprefix release/,$(RELEASE_LISTS))
	$(MAKE) --no-print-directory coverage-full

# ELABORATION CHECK
elab: $(addprefix elab-,$(BUILDS))

$(addprefix elab-,$(BUILDS)): elab-%: tools-check
	@mkdir -p $(BUILD)/elab
	@echo "elab $*"
	@$(call ELAB_CMD,$(PARAMS_$*),$(RTL)/kpu.f) > $(BUILD)/elab/$*.log 2>&1 \
	  || { cat $(BUILD)/elab/$*.log; echo "elab $*: FAILED (log $(BUILD)/elab/$*.log)"; exit 1; }
	@$(call ELAB_JUDGE,$(BUILD)/elab/$*.log,$*) \
	  || { echo "elab $*: FAILED (log $(BUILD)/elab/$*.log)"; exit 1; }

# SYNTHESIS
# Full-size large build at the slow corner, outside ci. It fails on a
# negative worst setup slack, a non-zero total negative slack, or a figure
# that is missing or unparsed.
synth: tools-check syn-libs-check
	@rm -rf $(BUILD)/synth
	@mkdir -p $(BUILD)/synth
	$(call SYN_CMD,$(PARAMS_large),$(RTL)/kpu.f,syn/kpu.sdc,$(BUILD)/synth) \
	  > $(BUILD)/synth/synth.log 2>&1 || { tail -40 $(BUILD)/synth/synth.log; exit 1; }
	@$(call SYN_SUMMARY,$(BUILD)/synth/synth.log)
	@python3 syn/check_slack.py $(call SYN_SLACK,$(BUILD)/synth)

# MUTATION TESTS
mutants: tools-check
	python3 scripts/mutants.py run --jobs $(JOBS) $(foreach b,$(BUILDS),--build '$(PARAMS_$(b))')

clean:
	rm -rf $(BUILD)
