# LAYOUT
# The small build is the layout build. It is synthesized at the slow corner,
# placed and routed whole by the flow in FLOW_HOME, and the routed netlist is
# proved equal to the RTL. Every miss fails the target.
include tools/pnr.mk

PNR_PARAMS = $(PARAMS_small)
PNR_BUILD = $(abspath $(BUILD))/pnr
PNR_CONFIG = $(abspath syn/pnr/config.mk)
PNR_SDC = syn/kpu.sdc
PNR_NAME = kpu_small
PNR_WORK = $(PNR_BUILD)/flow
PNR_RESULTS = $(PNR_WORK)/results/asap7/$(PNR_NAME)/base
PNR_REPORTS = $(PNR_WORK)/reports/asap7/$(PNR_NAME)/base
PNR_NETLIST = $(PNR_BUILD)/synth/kpu_top.v
PNR_SUMMARY = $(PNR_REPORTS)/summary.txt

# Synthesis and the proof read one copy of the RTL, taken at the start, so
# an edit made while the flow runs cannot set them apart.
PNR_RTL = $(PNR_BUILD)/rtl

# The -o options keep the flow from synthesizing again.
PNR_FLOW = $(MAKE) --no-print-directory -C $(PNR_WORK) -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(PNR_CONFIG) WORK_HOME=$(PNR_WORK) NUM_CORES=$(JOBS) \
  OPENROAD_EXE=$(PNR_EXE) SYNTH_NETLIST_FILES=$(PNR_NETLIST) \
  -o $(PNR_RESULTS)/1_2_yosys.v -o $(PNR_RESULTS)/1_2_yosys.sdc

.PHONY: pnr-check

pnr-check:
	@missing=""; \
	for tool in $(PNR_TOOLS) python3; do \
	  command -v $$tool >/dev/null 2>&1 || missing="$$missing $$tool"; \
	done; \
	if [ -n "$$missing" ]; then echo "error: not on PATH:$$missing" >&2; exit 1; fi
	@[ -n "$(FLOW_HOME)" ] && [ -f "$(FLOW_HOME)/Makefile" ] \
	  && [ -f "$(FLOW_HOME)/platforms/asap7/config.mk" ] \
	  || { echo "error: OpenROAD-flow-scripts with asap7 not found (is FLOW_HOME set?)" >&2; exit 1; }

pnr: pnr-check syn-libs-check
	@rm -rf $(PNR_BUILD)
	@mkdir -p $(PNR_BUILD)/synth $(PNR_RESULTS)
	@date +%s > $(PNR_BUILD)/start
	@cp -r $(RTL) $(PNR_RTL)

	@echo "pnr: synthesis of the small build"
	@$(call PNR_SYN_CMD,$(PNR_PARAMS),$(PNR_RTL)/kpu.f,$(PNR_SDC),$(PNR_BUILD)/synth) \
	  > $(PNR_BUILD)/synth/synth.log 2>&1 \
	  || { tail -40 $(PNR_BUILD)/synth/synth.log; exit 1; }

	@echo "pnr: floorplan, placement, clock tree, routing"
	@cp -p $(PNR_NETLIST) $(PNR_RESULTS)/1_2_yosys.v
	@cp -p $(PNR_SDC) $(PNR_RESULTS)/1_2_yosys.sdc
	@$(PNR_FLOW) finish > $(PNR_BUILD)/flow.log 2>&1 \
	  || { tail -40 $(PNR_BUILD)/flow.log; exit 1; }
	@date +%s > $(PNR_BUILD)/layout_end

	@echo "pnr: equivalence of the routed netlist"
	@status=0; \
	( $(call PNR_EQ_CMD,$(PNR_BUILD)/equiv,$(PNR_PARAMS),$(PNR_RTL)/kpu.f,$(PNR_RESULTS)/6_final.v,$(PNR_BUILD)/synth/stages) ) \
	  > $(PNR_BUILD)/equiv.log 2>&1 || status=$$?; \
	echo $$status > $(PNR_BUILD)/equiv_status; \
	[ $$status -eq 0 ] || tail -20 $(PNR_BUILD)/equiv.log
	@date +%s > $(PNR_BUILD)/end

	@python3 syn/pnr/check.py --summary $(PNR_SUMMARY) --equiv-status $(PNR_BUILD)/equiv_status \
	  --times $(PNR_BUILD)/start $(PNR_BUILD)/layout_end $(PNR_BUILD)/end
