# Layout of the 1 x 4 build on ASAP7, for the OpenROAD flow scripts

SYN_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
REPO_DIR := $(abspath $(SYN_DIR)/..)

export PLATFORM = asap7
export DESIGN_NAME = aq_qcu
export DESIGN_NICKNAME = aq_qcu

# Netlist from synthesis, made ahead of the flow from the same RTL and SDC
export SYNTH_NETLIST_FILES ?= $(REPO_DIR)/build/pnr/synth/aq_qcu.v
export SDC_FILE = $(SYN_DIR)/constraints.sdc

# RAM macros behind the wrappers in rtl/lib
RAM_MACROS = fakeram7_256x32 fakeram7_256x256 fakeram_256x64 fakeregfile_128x64
export ADDITIONAL_LEFS = $(foreach m,$(RAM_MACROS),$(PLATFORM_DIR)/lef/$(m).lef)
export ADDITIONAL_LIBS = $(foreach m,$(RAM_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(m).lib)
export GDS_ALLOW_EMPTY = fake.*

# Corners: slow for setup, fast for hold
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Floorplan
export CORE_UTILIZATION = 40
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
# A halo of 10 um leaves the router room around the macros' pins. With 5 um, the record FIFO's
# register files, whose read data each feed three output slots, left 250 to 900 spacing faults and
# shorts on M4 beside their read data pins in three runs once the FIFO's side RAM grew to 13 bits.
export MACRO_PLACE_HALO = 10 10
export PLACE_DENSITY_LB_ADDON = 0.10

# The record FIFO's register files are stacked by hand with their pins facing open rows in the
# 1 x 4 build, whose layout is routed. The full build keeps the macro placer's placement, because
# with the stack one of its integrator RAMs faced the register files' pins and its clock tree step
# missed setup at the slow corner by 4.15 ps.
ifneq ($(PNR_BUILD),2x8)
export MACRO_PLACEMENT_TCL = $(SYN_DIR)/macro_place.tcl
endif

# Full build only, so the 1 x 4 figures stand. Its macro placer lines most core edges with RAMs,
# and the pin placer put the drive channels' valid outputs behind the integrator's kernel RAMs,
# where their port buffers found no room, so pins are kept off the edges that macros face. With
# that alone make pnr-cts still missed setup by 63 ps at other outputs, because placement sees the
# ideal clock latency and the tree comes about 150 ps later, so the registers that drive outputs
# are also held at their pins during global placement.
ifeq ($(PNR_BUILD),2x8)
export PRE_IO_PLACEMENT_TCL = $(SYN_DIR)/pin_exclusions.tcl
export PIN_EXCLUSION_HALO = $(MACRO_PLACE_HALO)
export PRE_GLOBAL_PLACE_TCL = $(SYN_DIR)/port_registers.tcl
export POST_GLOBAL_PLACE_TCL = $(SYN_DIR)/port_registers_release.tcl
endif

# The stock floorplan and post-place repair steps set no dont-use cells of their own, and the
# repair at the floorplan put about 23,000 of them in
export PRE_FLOORPLAN_TCL = $(SYN_DIR)/dont_use.tcl
export PRE_REPAIR_TIMING_POST_PLACE_TCL = $(SYN_DIR)/dont_use.tcl

# Repair every violating endpoint, not only the worst few
export TNS_END_PERCENT = 100

# Hold repair margin of every path but those to the outputs and the macros' pins, which get margins
# of their own in the repairs after the clock tree and after global route (hold_margins.tcl).
# Detailed routing took at most 7 to 12 ps from the registers that the repair had left within 5 ps
# of their margin, in two layouts (make pnr).
export HOLD_SLACK_MARGIN = 15
export PRE_CTS_TCL = $(SYN_DIR)/hold_margins.tcl
export PRE_GLOBAL_ROUTE_TCL = $(SYN_DIR)/hold_margins.tcl
export POST_GLOBAL_ROUTE_TCL = $(SYN_DIR)/hold_margins_end.tcl

# Hold is repaired again after the clock tree with a higher buffer limit, as in the full build
export POST_CTS_TCL = $(SYN_DIR)/cts_corners.tcl

# Timing at each corner after the final report
export POST_FINAL_REPORT_TCL = $(SYN_DIR)/corners.tcl

export NUM_CORES ?= 4

# Setup is repaired with 30 ps to spare. Routing took back up to 30 ps at the AXI4 write data, and
# 17 to 26 ps on the input paths into the AXI4 write slice and the decoder port's slice, through
# the chains of hold buffers that the repair puts in front of registers fed by input ports.
export SETUP_SLACK_MARGIN = 30
