# Layout of one unit of a block for the ASAP7 platform of OpenROAD-flow-scripts.
# UNIT names the unit, PNR_MODULE its module, PNR_NETLIST its synthesized netlist and PNR_BUDGETS
# the port budgets of its block; all come from the make call.

export PLATFORM = asap7
export DESIGN_NAME = $(PNR_MODULE)
export DESIGN_NICKNAME = $(UNIT)
export PNR_UNIT = $(UNIT)
export PNR_BUDGETS
export SYNTH_NETLIST_FILES = $(PNR_NETLIST)
export VERILOG_FILES = $(PNR_NETLIST)
export SDC_FILE = $(PNR_SDC)

# RAM macros of the wrappers
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeram7_256x256.lef \
	$(PLATFORM_DIR)/lef/fakeregfile_128x64.lef
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeram7_256x256.lib \
	$(PLATFORM_DIR)/lib/NLDM/fakeregfile_128x64.lib
export MACRO_PLACE_HALO = 4 4
export MACRO_PLACEMENT_TCL = $(PNR_ROOT)/syn/pnr/macros.tcl
export GDS_ALLOW_EMPTY = fake.*

# Slow corner for setup, fast corner for hold
export CORNERS = WC BC
export CORNER = WC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Port delays and the reset follow the unit's own clock tree once it is built (see unit.sdc). The
# hook times them so and repairs timing in place of the flow's repair after the clock tree.
export SKIP_CTS_REPAIR_TIMING = 1
export POST_CTS_TCL = $(PNR_ROOT)/syn/pnr/port_clock.tcl

# Hold is repaired to 10 ps past the SDC's hold uncertainty, so that the wires of detailed routing,
# which no repair follows, leave a repaired path above zero.
export HOLD_SLACK_MARGIN = 10

# A unit's own clock tree may be held to a skew bound (CTS_MAX_SKEW in ps, a column of units.txt).
# Its port delays count from its earliest and latest leaves, so every port path pays the skew of the
# unit's tree, twice over on a path from an input straight to an output, while in the engine those
# paths end at other units' registers on one balanced tree.
ifneq ($(CTS_MAX_SKEW),)
export CTS_ARGS = -sink_clustering_enable -repair_clock_nets -max_skew $(CTS_MAX_SKEW)
endif

# A unit whose outputs hang on inputs through logic alone may keep the ports of each such path
# together on the die edge (GROUP_THROUGH_PORTS=1, a column of units.txt), because a die sized for
# thousands of pins leaves them far apart otherwise.
ifeq ($(GROUP_THROUGH_PORTS),1)
export PRE_IO_PLACEMENT_TCL = $(PNR_ROOT)/syn/pnr/port_groups.tcl
endif

export CORE_UTILIZATION ?= 40
export CORE_ASPECT_RATIO ?= 1
export PLACE_DENSITY ?= 0.55
