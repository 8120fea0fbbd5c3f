# GATE-LEVEL SIMULATION
# The small build's synthesized netlist, as make pnr leaves it, runs from
# unknown values with the ASAP7 cell models of the platform. The reset check
# runs on the RTL first, so that a failure on the netlist is known not to be
# the check's own. Then top-level tests of the small build run on the
# netlist, each as test:seed from its list. Every run must pass.
GATESIM_BUILD = $(abspath $(BUILD))/gatesim
GATESIM_NETLIST ?= $(PNR_NETLIST)
GATESIM_TESTS = res_prochot_path:101 res_thermtrip:141 res_overlap_random:151 duty_frame:131 \
  pin_prochot_latency:101 sensor_rc_random:201 dvfs_raise_lower:241 dvfs_random:321 \
  droop_latency:201 pwr_estimate:301 telem_log:331 reg_access:3
GATESIM_SEED = 1
GATESIM_TIMEOUT = 1800

GATESIM_CELL_DIR = $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GATESIM_CELL_MODELS = $(sort $(wildcard $(GATESIM_CELL_DIR)/asap7sc7p5t_*_RVT_*.v)) \
  $(GATESIM_CELL_DIR)/empty.v

# Only the checkers bound at the ports of kpu_top apply to a flat netlist.
GATESIM_CHECKERS = dv/checkers/kpu_top_checker.sv dv/checkers/kpu_safety_checker.sv \
  dv/checkers/kpu_apb_checker.sv

GATESIM_RTL_FILES = -F $(RTL)/macros/macros_sim.f -F $(RTL)/kpu.f
GATESIM_NETLIST_FILES = +incdir+$(RTL)/include $(GATESIM_CELL_MODELS) \
  -F $(RTL)/macros/macros_sim.f $(GATESIM_BUILD)/kpu_top.v

# passes on exit 0, a TEST PASSED line and no error line in log $(1)
GATESIM_JUDGE = grep -q '^TEST PASSED' $(1) && ! grep -Pq '$(SIM_ERROR_RE)' $(1)

# arguments: log name, top, files and plusargs, defines, seed
define GATESIM_RUN
	echo "gatesim: $(1)"; \
	status=0; \
	timeout $(GATESIM_TIMEOUT) $(call GATE_SIM_CMD,$(2),$(3),$(4),$(5)) \
	  > $(GATESIM_BUILD)/$(1).log 2>&1 || status=$$?; \
	if [ $$status -ne 0 ] || ! { $(call GATESIM_JUDGE,$(GATESIM_BUILD)/$(1).log); }; then \
	  tail -20 $(GATESIM_BUILD)/$(1).log; \
	  echo "gatesim: FAIL $(1) (exit $$status, log $(GATESIM_BUILD)/$(1).log)"; \
	  exit 1; \
	fi
endef

.PHONY: gatesim gatesim-check

gatesim-check:
	@[ -f "$(GATESIM_NETLIST)" ] \
	  || { echo "error: no netlist at $(GATESIM_NETLIST) (run make pnr first)" >&2; exit 1; }
	@[ -f "$(GATESIM_CELL_DIR)/empty.v" ] && [ -n "$(wildcard $(GATESIM_CELL_DIR)/asap7sc7p5t_*_RVT_*.v)" ] \
	  || { echo "error: ASAP7 cell models not found in $(GATESIM_CELL_DIR) (is FLOW_HOME set?)" >&2; exit 1; }

gatesim: tools-check gatesim-check
	@rm -rf $(GATESIM_BUILD)
	@mkdir -p $(GATESIM_BUILD)
	@cp $(GATESIM_NETLIST) $(GATESIM_BUILD)/kpu_top.v
	@$(call GATESIM_RUN,reset_rtl,tb_reset,$(GATESIM_RTL_FILES) dv/tb/tb_reset.sv,KPU_SMALL,$(GATESIM_SEED))
	@$(call GATESIM_RUN,reset_netlist,tb_reset,$(GATESIM_NETLIST_FILES) dv/tb/tb_reset.sv,KPU_SMALL KPU_NETLIST,$(GATESIM_SEED))
	@for entry in $(GATESIM_TESTS); do \
	  test=$${entry%:*}; \
	  seed=$${entry#*:}; \
	  $(call GATESIM_RUN,$$test.$$seed,tb_top,$(GATESIM_NETLIST_FILES) $(GATESIM_CHECKERS) -F dv/tb/tb.f \
	    +TEST=$$test,KPU_SMALL KPU_NETLIST,$$seed); \
	done
	@echo "gatesim: passed"
