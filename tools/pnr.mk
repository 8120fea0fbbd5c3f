PNR_TOOLS := gatesyn laypnr eqcheck

# LAYOUT SYNTHESIS
# Same libraries, cell exclusions and constraints as SYN_CMD. The flags form
# is used because it also writes the inner stages that guide the proof. The
# run record fails the run on a constraint that it cannot apply, as in
# SYN_CMD.
# arguments: parameters, file list, constraints, output folder
PNR_SYN_CMD = gatesyn --run-record $(4)/run.json --top kpu_top -F $(2) $(addprefix -G ,$(1)) \
  $(addprefix --lib ,$(SYN_LIBS)) $(foreach d,$(SYN_DONT_USE),--dont-use '$(d)') \
  --sdc $(3) --reset rst_n --same-polarity --threads $(SYN_THREADS) \
  --stages $(4)/stages --stat $(4)/stat.txt -o $(4)/kpu_top.v

# PLACE AND ROUTE
# The flow's scripts run on laypnr in place of openroad.
PNR_EXE = $(shell command -v laypnr)

# EQUIVALENCE
# The checker refuses inputs in its working folder and paths through links,
# so it runs in $(1) with everything copied into $(1)/in. An x of the
# reference is not taken as a don't-care.
# arguments: working folder, parameters, file list, routed netlist, stages
PNR_EQ_LIBS = $(filter %_SS_nldm_220123.lib %_SS_nldm_211120.lib.gz %_SS_nldm_220122.lib.gz \
  %/fakeregfile_64x64.lib,$(SYN_LIBS))
PNR_EQ_BUDGET_S ?= 3600
empty :=
space := $(empty) $(empty)
comma := ,
define LAYOUT_EQ_JOB
input_paths:
  - ['in/ref.v', 'in/ref.v.boxes']
  - ['in/kpu_top.v', 'in/ref.v.boxes']
verilog_design1_top: 'kpu_top'
verilog_design2_top: 'kpu_top'
liberty_files: [$(subst $(space),$(comma) ,$(foreach l,$(PNR_EQ_LIBS),'$(l)'))]
mode: replace
golden_x: free
coarse_cells: true
clock: ['clk']
reset: {rst_n: 0}
reset_cycles: 1
hints: ['in/stages']
threads: $(JOBS)
budget_wall_s: $(PNR_EQ_BUDGET_S)
report_json: 'report.json'
endef
export LAYOUT_EQ_JOB

PNR_EQ_CMD = rm -rf $(1) && mkdir -p $(1)/in && \
  cp $(4) $(1)/in/kpu_top.v && cp -r $(5) $(1)/in/stages && \
  gatesyn ref --top kpu_top -F $(3) $(addprefix -G ,$(2)) \
    $(addprefix --lib ,$(PNR_EQ_LIBS)) --findings $(1)/in/ref.found -o $(1)/in/ref.v && \
  printf '%s\n' "$$LAYOUT_EQ_JOB" > $(1)/job.yaml && \
  cd $(1) && eqcheck --config job.yaml
