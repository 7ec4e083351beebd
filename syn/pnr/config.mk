# Unit layout on ASAP7

# Unit and netlist
# The caller sets UNIT, UNIT_NETLIST and UNIT_MACROS for each unit.
export PLATFORM = asap7
export DESIGN_NAME = $(UNIT)
export DESIGN_NICKNAME = $(UNIT)
export VERILOG_FILES = $(UNIT_NETLIST)
export SYNTH_NETLIST_FILES = $(UNIT_NETLIST)
export SDC_FILE = $(dir $(DESIGN_CONFIG))kls_unit.sdc

# Corners
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Memory macros
# The halo is wider than the platform's 2 um, to leave room for the wires and tie cells at the
# macros' pin edges, where a pin sits on every third M4 track.
export ADDITIONAL_LEFS = $(foreach macro,$(UNIT_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(UNIT_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export MACRO_PLACE_HALO = 6 6
export GDS_ALLOW_EMPTY = fake.*

# Pin access of the macros
# A macro pin is an M4 square of 0.024 um on its edge, with the macro's M4 supply rails 0.024 um
# behind it. A via from M5 into it needs an M4 patch that reaches the rails, so M5 is kept off the
# pins and 0.1 um in front of them, and the router enters each pin along M4 from outside.
export POST_PDN_TCL = $(dir $(DESIGN_CONFIG))pin_edges.tcl

# Macro placement by script
# A unit with a script of its own has its macros placed by it. The data array uses one, so its 256
# tiles stand in the order of bank, column and row and each bank's code logic lies among its own
# tiles, an order that the flow's placer is not given.
export MACRO_PLACEMENT_TCL = $(wildcard $(dir $(DESIGN_CONFIG))$(UNIT).macros.tcl)

# Floorplan and placement
export CORE_UTILIZATION = $(or $(UTILIZATION_$(UNIT)),40)
export CORE_ASPECT_RATIO = $(or $(ASPECT_RATIO_$(UNIT)),1)
export CORE_MARGIN = 2
export PLACE_DENSITY = 0.55

# Units of low utilization
# Units with far more port bits than cell area take a lower utilization that gives the pins enough
# die edge, about 0.1 um a pin at every second track plus a quarter.
UTILIZATION_kls_stash_full = 2
UTILIZATION_kls_partition_full = 12
UTILIZATION_kls_dir_decide_full = 20
UTILIZATION_kls_directory_full = 20
UTILIZATION_kls_tag_decide_full = 3
UTILIZATION_kls_io_rsp_full = 6
UTILIZATION_kls_data_buf_full = 30

# Units of macros
# The data array is nearly all macro area. Its 32 columns of eight tiles, each 166.6 um tall, fit
# a core about 1.4 times as tall as wide, at the utilization that leaves channels of about 20 um.
UTILIZATION_kls_data_array_full = 60
ASPECT_RATIO_kls_data_array_full = 1.4

# Hold repair
# A small margin is kept at the fast corner, because hold is repaired before the wires exist.
# Units that capture wide ports in registers with no logic in between need more hold buffers than
# the repair's default cap of a fifth of the cells. After the clock tree, hold is repaired once
# more with a cap of HOLD_BUFFER_PERCENT of the cells.
export HOLD_SLACK_MARGIN = 20
export HOLD_BUFFER_PERCENT = $(or $(HOLD_BUFFER_PERCENT_$(UNIT)),60)
export POST_CTS_TCL = $(if $(HOLD_BUFFER_PERCENT_$(UNIT)),,$(dir $(DESIGN_CONFIG))hold_repair.tcl)

# Hold buffer cap of a unit
# The data buffer takes about 5,000 input bits straight into registers, which sit behind a clock
# tree of about 320 ps at the slow corner. Their padding needs several times the default cap, so
# that unit passes its own cap to every timing repair of the clock tree and global routing steps,
# in place of the repair after the clock tree.
HOLD_BUFFER_PERCENT_kls_data_buf_full = 100
export PRE_CTS_TCL = $(if $(HOLD_BUFFER_PERCENT_$(UNIT)),$(dir $(DESIGN_CONFIG))hold_buffers.tcl)
export PRE_GLOBAL_ROUTE_TCL = $(PRE_CTS_TCL)

# Corner, routing and cell figures for the summary
export POST_FINAL_REPORT_TCL = $(dir $(DESIGN_CONFIG))unit_report.tcl
