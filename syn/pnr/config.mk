# Layout of the reduced build on ASAP7

export PLATFORM = asap7
export DESIGN_NAME = ppk_top
export DESIGN_NICKNAME = ppk_top_reduced

# Netlist and constraints
export SYNTH_NETLIST_FILES = $(PNR_NETLIST)
export SDC_FILE = $(DESIGN_DIR)/../constraints.sdc

# Slow and fast corners
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# RAM macros
MACRO_NAMES = fakeram7_256x256 fakeram7_64x256 fakeram7_128x64 fakeregfile_128x64 fakeregfile_64x64
export ADDITIONAL_LEFS = $(foreach macro,$(MACRO_NAMES),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(MACRO_NAMES),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY = fake.*

# Macro channels
# Every store macro has its pins on its left edge on M4, a track at each pin
# pitch, so the halo is wide across that edge and narrow above and below.
# The placement blockage takes the wider value on every side.
export MACRO_PLACE_HALO = 12 4

# Floorplan
# The macros take about 70% of the synthesized area and their halos about as
# much again, so the standard cells fill about a quarter of what is left.
export CORE_UTILIZATION = 40
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY = 0.50

# Timing repair before placement
# Without placed wires the repair times nets with the library's wire load
# models, which gave -88 ns on high-fanout nets and resized 154,668 gates in
# its first pass, until the run was stopped at 5 GB by the machine's memory
# limit. The floorplan therefore only removes the synthesis buffers, and the
# repairs after placement, clock tree synthesis and global routing fix timing.
export REMOVE_ABC_BUFFERS = 1

# Reset timing before placement
export PRE_FLOORPLAN_TCL = $(DESIGN_DIR)/reset_untimed.tcl
export PRE_CTS_TCL = $(DESIGN_DIR)/reset_timed.tcl

# Run time on about a million cells
# Global placement is not timing driven and repair stops after the worst 5%
# of the failing endpoints, to keep the layout near an hour at this size.
export GPL_TIMING_DRIVEN = 0
export TNS_END_PERCENT = 5
export SKIP_LAST_GASP = 1

# Slack at each corner
# The stage metrics are not reported, because their timing reports pushed the
# floorplan step past the memory that the shared machine left free. The hook
# below reports the slack of each corner after clock tree synthesis, global
# routing and the final step.
export SKIP_REPORT_METRICS = 1
export POST_CTS_TCL = $(DESIGN_DIR)/corner_slack.tcl
export POST_GLOBAL_ROUTE_TCL = $(DESIGN_DIR)/corner_slack.tcl
export POST_FINAL_REPORT_TCL = $(DESIGN_DIR)/corner_slack.tcl

# Routing state
# The stock flow stops after detailed routing when a net is unrouted, and the
# hook below writes that state as a figure of its own.
export POST_DETAIL_ROUTE_TCL = $(DESIGN_DIR)/route_check.tcl
