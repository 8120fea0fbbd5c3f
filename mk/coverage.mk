# COVERAGE
# Line, branch and cover-point coverage of the RTL, measured in Verilator
# over every line of the test lists. COVERAGE_SUBSET may name a file of
# '<test> <build> <seed>' lines to run instead.
COVERAGE_SUBSET ?=
COVERAGE_TIMEOUT ?= 2400

coverage: tools-check
	python3 dv/coverage/coverage.py --jobs $(JOBS) --rtl $(RTL) --out $(BUILD)/coverage \
	  --timeout $(COVERAGE_TIMEOUT) \
	  $(if $(COVERAGE_SUBSET),--subset $(COVERAGE_SUBSET)) \
	  $(if $(LIST),--list $(LIST)) $(if $(TEST),--test $(TEST))
