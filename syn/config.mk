# DESIGN
# One unit of the default build, named by UNIT, from its synthesized netlist (PNR_NETLIST). The
# unit's module is PNR_TOP where that is given, so the reports of one module under two sets of
# parameters go to two folders.
PNR_SYN_DIR := $(dir $(DESIGN_CONFIG))

export PLATFORM = asap7
export DESIGN_NAME = $(or $(PNR_TOP),$(UNIT))
export DESIGN_NICKNAME = $(UNIT)
export VERILOG_FILES = $(PNR_NETLIST)
export SYNTH_NETLIST_FILES = $(PNR_NETLIST)
export SDC_FILE = $(PNR_SYN_DIR)pnr.sdc

# CORNERS
# Timing is repaired and signed off at the slow corner and the fast corner together.
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# RAM MACROS
# Every macro behind the RAM wrappers is offered, whichever the unit uses. They have no GDS.
include $(PNR_SYN_DIR)asap7.mk
export ADDITIONAL_LEFS = $(ASAP7_MACRO_LEFS)
export ADDITIONAL_LIBS = $(ASAP7_MACRO_LIBS)
export GDS_ALLOW_EMPTY = fake.*
export MACRO_PLACE_HALO = 2 2
export POST_MACRO_PLACE_TCL = $(PNR_SYN_DIR)pnr_macros.tcl

# FLOORPLAN AND PLACEMENT
export CORE_UTILIZATION ?= 40
export PLACE_DENSITY ?= 0.60
export TNS_END_PERCENT = 100

# Hold is repaired on the estimated clock tree and wires. After detailed routing the extracted
# ones took back up to 24.9 ps at the fast corner, most at the data pins of RAM macros, so the
# repair aims 30 ps above zero. At 40 ps the correlator's register chains ran out of buffers.
export HOLD_SLACK_MARGIN = 30
export POST_CTS_TCL = $(PNR_SYN_DIR)pnr_hold.tcl

# SIGN-OFF
export POST_FINAL_REPORT_TCL = $(PNR_SYN_DIR)pnr_signoff.tcl
