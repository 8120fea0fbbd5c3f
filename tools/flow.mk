TOOLS := poppy gatesyn laypnr eqcheck

# VERSIONS
TOOL_VERSIONS = poppy --version; gatesyn --version; laypnr --version; eqcheck --version

# SIMULATION
# The test runner takes these through the environment. Placeholders in
# braces are filled in per test.
#
# SIM_CMD compiles and runs one test. Its random two-state start bypasses
# the compile cache, so every call compiles afresh. The coverage script
# reruns known issues with it.
SIM_CMD = poppy sim --top tb_top -F {rtl}/macros/macros_sim.f -F {rtl}/kpu.f {checkers} -F {dv}/tb/tb.f \
  {defines} +TEST={test} --seed {seed} \
  --two-state=random:{seed} --two-state-module kpu_top {plusargs}

# make test runs its tests as rows of one batch, which compiles each build
# once and runs every row of it on that image. A row differs from SIM_CMD
# only in its start: the image is compiled with the draw of seed 1, and
# kpu_sim_start redraws kpu_top at time 0 from the row's seed, which gives
# the same start as --two-state=random:{seed}. With --two-state=random and
# no seed instead, every row of a batch would silently take the first row's
# start. A design that redraws runs about five times slower unless
# --redraw-fast is given.
SIM_ROW = --top tb_top --top kpu_sim_start {tools}/sim_start.sv \
  -F {rtl}/macros/macros_sim.f -F {rtl}/kpu.f {checkers} -F {dv}/tb/tb.f \
  {defines} +TEST={test} --seed {seed} +START_SEED={seed} \
  --two-state=random:1 --two-state-module kpu_top --redraw-fast {plusargs}
SIM_BATCH = poppy batch --plain --lanes {lanes} --out {out} -j {jobs} --timeout {timeout}
# A batch writes rows/N/stdout and rows/N/stderr, and when its last row
# ends, records.txt with a line per row giving its exit status or time-out.
SIM_BATCH_RECORDS = records.txt
SIM_BATCH_ROW_LOGS = rows/{row}/stdout rows/{row}/stderr
SIM_BATCH_RECORD_RE = ^(?P<row>\d+) V (EXIT status=(?P<status>\d+)|(?P<timeout>NONE timeout))

# A row of the current limiter's unit bench, with the same redrawn start
# on kpu_icc.
ICC_SIM_ROW = --top tb_icc --top kpu_sim_start {tools}/sim_start.sv \
  +incdir+{rtl}/include -F {rtl}/common/common.f -F {rtl}/icc/icc.f -F {dv}/icc/tb_icc.f \
  {defines} +TEST={test} --seed {seed} +START_SEED={seed} \
  --two-state=random:1 --two-state-module kpu_icc --redraw-fast {plusargs}

SIM_SMALL_DEFINE = +define+KPU_SMALL
SIM_ERROR_RE = ^(ERROR|FATAL):|\[ProcAssertFail\]|^\S+:\d+: error:|^poppy: error:
SIM_BUILD_ERROR_RE = ^\S+:\d+: error:|^poppy: error:

export KPU_SIM_CMD := $(SIM_CMD)
export KPU_SIM_ROW := $(SIM_ROW)
export KPU_SIM_BATCH := $(SIM_BATCH)
export KPU_SIM_BATCH_RECORDS := $(SIM_BATCH_RECORDS)
export KPU_SIM_BATCH_ROW_LOGS := $(SIM_BATCH_ROW_LOGS)
export KPU_SIM_BATCH_RECORD_RE := $(SIM_BATCH_RECORD_RE)
export KPU_ICC_SIM_ROW := $(ICC_SIM_ROW)
export KPU_SIM_SMALL_DEFINE := $(SIM_SMALL_DEFINE)
export KPU_SIM_ERROR_RE := $(SIM_ERROR_RE)
export KPU_SIM_BUILD_ERROR_RE := $(SIM_BUILD_ERROR_RE)

# GATE-LEVEL SIMULATION
# Four states from unknown values, with the cells' timing left out. There is
# no random two-state start here: every register starts as x.
# arguments: top, files and plusargs, defines, seed
GATE_SIM_CMD = poppy sim --top $(1) -nospecify $(addprefix +define+,$(3)) --seed $(4) $(2)

# ELABORATION CHECK
# Refuses latches, combinational loops, undriven and multiply driven nets.
# The arguments are the parameter settings (NAME=VALUE) and the file list.
ELAB = gatesyn lint
ELAB_FLAGS = --top kpu_top --rules chip --no-latches
# The behavioural models of the RAM macros are trusted and not judged.
ELAB_MACRO_MODELS = $(wildcard $(RTL)/macros/*.v)
ELAB_CMD = $(ELAB) $(ELAB_FLAGS) $(addprefix --ours ,$(ELAB_MACRO_MODELS)) \
  $(addprefix -G ,$(1)) -F $(2)
# Passes the log $(1) of build $(2) only when each line is the header, a
# note or a warning waived in elab_waivers.txt, and no waiver of the build
# is left unused.
ELAB_JUDGE = python3 tools/elab_check.py --log $(1) --build $(2) --rtl $(RTL)

# SYNTHESIS
# ASAP7 RVT cells at the slow corner (SS, 0.63 V, 100 C). The cells that
# the platform keeps out of the flow are kept out here as well.
ASAP7_LIB_DIR = $(FLOW_HOME)/platforms/asap7/lib/NLDM
SYN_LIBS = \
  $(ASAP7_LIB_DIR)/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
  $(ASAP7_LIB_DIR)/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
  $(ASAP7_LIB_DIR)/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
  $(ASAP7_LIB_DIR)/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
  $(ASAP7_LIB_DIR)/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz \
  $(ASAP7_LIB_DIR)/fakeregfile_128x64.lib \
  $(ASAP7_LIB_DIR)/fakeregfile_64x64.lib
SYN_DONT_USE = *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*
SYN_THREADS ?= $(JOBS)
SYN = gatesyn
SYN_SCRIPT = tools/synth.tcl
# arguments: parameters, file list, constraints, output folder
# The run record makes a constraint that synthesis cannot apply end the run
# with exit 2 (SDC-002), where it would otherwise only warn.
SYN_CMD = $(SYN) --run-record $(4)/run.json $(SYN_SCRIPT) -top kpu_top -list $(2) -sdc $(3) -out $(4) \
  -threads $(SYN_THREADS) $(foreach p,$(1),-param $(p)) \
  $(foreach l,$(SYN_LIBS),-lib $(l)) $(foreach d,$(SYN_DONT_USE),-dont_use '$(d)')

.PHONY: syn-libs-check
syn-libs-check:
	@for lib in $(SYN_LIBS); do \
	  [ -f "$$lib" ] || { echo "error: library $$lib not found (is FLOW_HOME set?)" >&2; exit 1; }; \
	done

# TOOL CHECK
.PHONY: tools-check
tools-check:
	@missing=""; \
	for tool in $(TOOLS) $(OPEN_TOOLS); do \
	  command -v $$tool >/dev/null 2>&1 || missing="$$missing $$tool"; \
	done; \
	if [ -n "$$missing" ]; then \
	  echo "error: not on PATH:$$missing" >&2; exit 1; \
	fi

.PHONY: tools-versions
tools-versions:
	@$(TOOL_VERSIONS)

# cell count, area and slack lines of the synthesis log $(1)
SYN_SUMMARY = grep -E '^(cells|registers|area|worst slack|total negative slack) ' $(1)
# file of the synthesis folder $(1) with the worst setup slack and the total
# negative slack in ps, one "name value" line each
SYN_SLACK = $(1)/slack.txt
