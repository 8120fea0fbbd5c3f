export DESIGN_NAME = kpu_top
export DESIGN_NICKNAME = kpu_small
export PLATFORM = asap7

# NETLIST AND CONSTRAINTS
# The netlist comes from synthesis of the small build, which the make
# include passes in as SYNTH_NETLIST_FILES.
export VERILOG_FILES = $(SYNTH_NETLIST_FILES)
export SDC_FILE = $(abspath $(dir $(DESIGN_CONFIG))../kpu.sdc)

# RAM MACROS
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeregfile_64x64.lef
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeregfile_64x64.lib
export GDS_ALLOW_EMPTY = fake.*
export MACRO_PLACE_HALO = 2 2

# CORNERS
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# FLOORPLAN
export CORE_UTILIZATION = 45
export PLACE_DENSITY = 0.60

# SUMMARY
export POST_FINAL_REPORT_TCL = $(dir $(DESIGN_CONFIG))summary.tcl
