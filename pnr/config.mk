# BLOCK
export PLATFORM = asap7
export DESIGN_NAME = $(PNR_UNIT)
export DESIGN_NICKNAME = $(PNR_BLOCK)
export SYNTH_NETLIST_FILES = $(PNR_NETLIST)
export SDC_FILE = $(PNR_HOME)/syn/layout.sdc

# CORNERS
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# RAM MACROS
MACRO_DIR = $(FLOW_HOME)/platforms/asap7
export ADDITIONAL_LEFS = $(sort $(wildcard $(MACRO_DIR)/lef/fakeram7_*.lef $(MACRO_DIR)/lef/fakeregfile_*.lef))
export ADDITIONAL_LIBS = $(sort $(wildcard $(MACRO_DIR)/lib/NLDM/fakeram7_*.lib $(MACRO_DIR)/lib/NLDM/fakeregfile_*.lib))
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*

# FLOORPLAN AND PLACEMENT
# A block with wide ports needs a die whose edge holds every pin, so its own file can lower the
# utilization below that of its cells.
-include $(PNR_HOME)/pnr/blocks/$(PNR_BLOCK).mk
export CORE_UTILIZATION ?= 45
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY_LB_ADDON = 0.10

# TIMING REPAIR
# Hold is repaired to 20 ps above zero before routing because routed wires at the fast corner
# took up to 8 ps of hold slack from short register-to-register paths.
# A block's own file can raise the margin.
export HOLD_SLACK_MARGIN ?= 20

# HOOKS
export PRE_RESIZE_TCL = $(PNR_HOME)/pnr/time_reset.tcl
export PRE_DETAIL_PLACE_TCL = $(PNR_HOME)/pnr/time_reset.tcl
export PRE_REPAIR_TIMING_POST_PLACE_TCL = $(PNR_HOME)/pnr/time_reset.tcl
export PRE_CTS_TCL = $(PNR_HOME)/pnr/time_reset.tcl
export POST_CTS_TCL = $(PNR_HOME)/pnr/hold_repair.tcl

# SIGN-OFF FIGURES
export POST_FINAL_REPORT_TCL = $(PNR_HOME)/pnr/signoff.tcl

export NUM_CORES = 3
