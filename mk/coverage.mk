# COVERAGE
# Line, branch and cover-point coverage of the RTL, measured in Verilator
# over the test lists. CI runs the small build's entries, make release every
# entry on both builds. COVERAGE_SUBSET may name a file of
# '<test> <build> <seed>' lines to run instead.
COVERAGE_SUBSET ?=
COVERAGE_TIMEOUT ?= 2400

COVERAGE = python3 dv/coverage/coverage.py --jobs $(JOBS) --rtl $(RTL) \
  --timeout $(COVERAGE_TIMEOUT) \
  $(if $(COVERAGE_SUBSET),--subset $(COVERAGE_SUBSET)) \
  $(if $(LIST),--list $(LIST)) $(if $(TEST),--test $(TEST))

.PHONY: coverage-full coverage-model

coverage: tools-check
	$(COVERAGE) --out $(BUILD)/coverage

# The model alone, which make coverage then finds built
coverage-model: tools-check
	$(COVERAGE) --build-only --out $(BUILD)/coverage

coverage-full: tools-check
	$(COVERAGE) --full --out $(BUILD)/coverage-full
