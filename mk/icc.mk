# CURRENT LIMITER UNIT BENCH
# Both builds, a batch row per line of dv/icc/icc.list. ICC_RTL points the
# bench at another RTL folder.
ICC_RTL ?= $(RTL)

.PHONY: test-icc
test-icc: tools-check
	python3 dv/icc/run_icc.py --jobs $(JOBS) --rtl $(ICC_RTL) --out $(BUILD)/icc \
	  $(if $(TEST),--test $(TEST))
