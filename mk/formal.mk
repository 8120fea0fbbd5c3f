# FORMAL PROOFS
# Each job is one SymbiYosys file in formal/, or one task of it as FILE-TASK.
# A job passes only when sby exits 0 and its log ends with a PASS, so a
# failed, undecided or timed-out proof, or a log without a result, fails
# the target.
FORMAL_DIR := formal
FORMAL_BUILD = $(abspath $(BUILD))/formal
# On two cores the brake's 40-step proof shares its core with the other
# proofs and the simulations, and needs about 18 minutes there against 9 on
# eight cores, so the limit leaves room for that.
FORMAL_TIMEOUT ?= 1800
FORMAL_TOOLS := sby yosys yosys-abc yosys-smtbmc yices-smt2
# Longest first, as measured by make formal JOBS=8
FORMAL_JOBS := \
  brake \
  duty \
  telem_log-entries \
  dvfs-ratio \
  resolve \
  icc \
  dvfs-handshake \
  dvfs-vid_lead \
  reg \
  resolve_raise \
  telem_log-drops \
  filter \
  pin

.PHONY: formal formal-tools-check $(addprefix formal-,$(FORMAL_JOBS))

formal: formal-tools-check
	@$(MAKE) --no-print-directory -j $(JOBS) $(addprefix formal-,$(FORMAL_JOBS))
	@echo "formal: $(words $(FORMAL_JOBS)) proofs passed"

formal-tools-check:
	@for tool in $(FORMAL_TOOLS); do \
	  command -v $$tool >/dev/null 2>&1 || { echo "error: $$tool not on PATH" >&2; exit 1; }; \
	done

$(addprefix formal-,$(FORMAL_JOBS)): formal-%:
	@mkdir -p $(FORMAL_BUILD)
	@file=$(firstword $(subst -, ,$*)); task=$(word 2,$(subst -, ,$*)); \
	start=$$(date +%s); \
	status=0; \
	(cd $(FORMAL_DIR) && timeout $(FORMAL_TIMEOUT) sby -f -d $(FORMAL_BUILD)/$* $$file.sby $$task) \
	  > $(FORMAL_BUILD)/$*.log 2>&1 || status=$$?; \
	result=$$(grep -o 'DONE ([A-Z]*' $(FORMAL_BUILD)/$*.log | tail -n 1 | cut -c7- || true); \
	if [ $$status -eq 0 ] && [ "$$result" = PASS ]; then \
	  echo "formal $*: PASS, $$(( $$(date +%s) - start )) s"; \
	else \
	  grep -E 'summary|DONE|ERROR' $(FORMAL_BUILD)/$*.log | tail -n 12 || true; \
	  [ $$status -ne 124 ] || echo "formal $*: no result within $(FORMAL_TIMEOUT) s"; \
	  echo "formal $*: FAILED (exit $$status, result $${result:-not found}, log $(FORMAL_BUILD)/$*.log)"; \
	  exit 1; \
	fi
