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
export BC_LIB_FILES = $(XRT_BC_MATCHED_LIBS) $(ADDITIONAL_LIBS)
export XRT_BC_KIT_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# The kit's FF SIMPLE file gives XOR2, XNOR2 and HAxp5 a default timing group
# for each input on top of the conditional ones of the SS file. Cells link to
# the WC library, and the timer would pass those groups by at BC. BC reads
# copies of the FF files without groups that the SS cells lack, written to the
# flow's objects folder, and corners.tcl times the routed design again on the
# kit's own FF files. Each pair is matched by cell family (AO, INVBUF, OA, SEQ,
# SIMPLE).
XRT_LIBERTY_MATCH = $(XRT_SYN_DIR)/liberty_match.py
XRT_BC_LIB_DIR = $(abspath $(or $(WORK_HOME),.))/objects/lib_bc
XRT_LIB_FAMILY = _$(word 2,$(subst _, ,$(notdir $(1))))_
XRT_BC_PAIRS = $(foreach lib,$(BC_NLDM_LIB_FILES),$(foreach linked,$(WC_NLDM_LIB_FILES),\
  $(if $(findstring $(call XRT_LIB_FAMILY,$(lib)),$(notdir $(linked))),$(linked) $(lib))))
XRT_BC_MATCHED_LIBS = $(eval XRT_BC_MATCHED_LIBS := $(shell set -e; mkdir -p $(XRT_BC_LIB_DIR); \
  set -- $(XRT_BC_PAIRS); while [ -n "$${2:-}" ]; do \
    copy=$(XRT_BC_LIB_DIR)/$$(basename $$2 .gz); \
    if [ ! $$copy -nt $$2 ] || [ ! $$copy -nt $(XRT_LIBERTY_MATCH) ]; then \
      python3 $(XRT_LIBERTY_MATCH) $$1 $$2 $$copy >&2; fi; \
    echo $$copy; shift 2; done))$(if $(filter 0,$(.SHELLSTATUS)),,$(error BC Liberty copies were not written))$(XRT_BC_MATCHED_LIBS)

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

# LIMITS
# The miss-register write data of fetch runs to RAM tiles in both side
# columns. After routing its slew reached 371 ps against the 320 ps limit that
# repair had met on the global routes, so repair keeps 30 % of each slew limit
# in hand.
ifeq ($(DESIGN_NAME),xrt_fetch)
export SLEW_MARGIN = 30
endif

# TIMING REPAIR
# The ray store's port paths into its RAM tiles lose a few ps of hold at BC
# between the last repair and the detailed route, so they are repaired with
# more in hand.
ifeq ($(DESIGN_NAME),xrt_raystore)
export HOLD_SLACK_MARGIN = 25
endif

# The triangle and transform pipes hold thousands of delay-line hops of one
# flop and one inverter, which meet hold at BC by 5 to 10 ps after the 20 ps
# uncertainty. A 10 ps margin padded every one of them, while hold slack near
# the target moved by at most 5.5 ps from the global route estimate to the
# routed design, so these two repair to 6 ps. The line delays of the box pipe
# (record_pipe) are hops of the same kind, and the box keeps 11,921 hold
# buffers at 6 ps against 30,177 at 10 ps.
ifneq ($(filter $(DESIGN_NAME),xrt_tri xrt_xform xrt_box),)
export HOLD_SLACK_MARGIN = 6
endif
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
