# DESIGN
# The unit and its netlist come from the caller, which synthesizes the unit
# with syn/xrt.sdc first. Layout takes the netlist as it is.
XRT_SYN_DIR := $(patsubst %/,%,$(dir $(abspath $(lastword $(MAKEFILE_LIST)))))

export PLATFORM = asap7
export DESIGN_NAME ?= xrt_mem_port
export SYNTH_NETLIST_FILES ?= $(XRT_NETLIST)
export VERILOG_FILES = $(SYNTH_NETLIST_FILES)
export SDC_FILE = $(XRT_SYN_DIR)/xrt.sdc
export XRT_TIME_RESET = 1

# RAM MACROS
# The RAM wrappers map arrays over 4096 bits to these tiles. Their Liberty
# files hold one corner, so both corners read the same file.
XRT_MACROS = fakeram7_256x256 fakeram7_64x256 fakeregfile_128x64 fakeregfile_64x64
export ADDITIONAL_LEFS = $(foreach macro,$(XRT_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(XRT_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY = fake.*
export MACRO_PLACE_HALO = 2 2

# The tiles are placed in columns by macro_place.tcl and locked, so the macro
# placer leaves them alone. Placed by the macro placer, their pin edges ended
# 1 to 4 um from the next tile and did not route.
export MACRO_PLACEMENT_TCL = $(XRT_SYN_DIR)/macro_place.tcl

# CORNERS
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# FLOORPLAN
# The memory port has more pins than logic, so its die is sized by the pins.
# Traversal control and the ray store are mostly register files, which need
# room around their pin edges.
ifeq ($(DESIGN_NAME),xrt_mem_port)
export CORE_UTILIZATION = 25
endif
ifeq ($(DESIGN_NAME),xrt_trav)
export CORE_UTILIZATION = 35
endif
ifeq ($(DESIGN_NAME),xrt_raystore)
export CORE_UTILIZATION = 25
endif
ifeq ($(DESIGN_NAME),xrt_fetch)
# Fetch has some 4,600 ports and RAM columns down both sides (x 6 to 93 um
# and 301 to 334 um on this die). Ports along the columns overflowed the
# global route under them, so ports go only on the top and bottom edges
# between the columns, on two layers. The die is fixed because the excluded
# stretches follow it. The wider channel in front of the RAM pins carries the
# data lines of the outer column.
export CORE_UTILIZATION =
export DIE_AREA = 0 0 340 340
export CORE_AREA = 2 2 338 338
export XRT_MACRO_CHANNEL = 20
export IO_PLACER_V = M5 M7
export PLACE_PINS_ARGS = -exclude left:* -exclude right:* -exclude bottom:0-100 \
  -exclude top:0-100 -exclude bottom:296-340 -exclude top:296-340
endif
export CORE_UTILIZATION ?= 50
export CORE_ASPECT_RATIO ?= 1
export CORE_MARGIN ?= 2
export PLACE_DENSITY_LB_ADDON ?= 0.10

# TIMING REPAIR
export HOLD_SLACK_MARGIN ?= 10
export SETUP_SLACK_MARGIN ?= 10

# Hold repair again after the clock tree, without the buffer cap
export POST_CTS_TCL = $(XRT_SYN_DIR)/cts_hold.tcl

# REPORTS
export POST_FINAL_REPORT_TCL = $(XRT_SYN_DIR)/corners.tcl

# PORT CLOCK
# The repair after the clock tree runs in cts_hold.tcl instead, once the port
# delays count from the tree at each corner.
export SKIP_CTS_REPAIR_TIMING = 1
