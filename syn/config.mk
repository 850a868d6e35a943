SYN_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
PROJECT_DIR := $(abspath $(SYN_DIR)/..)

# DESIGN
# A unit can be laid out alone from its own netlist, for example DESIGN_NAME=mo_tm.
export PLATFORM = asap7
export DESIGN_NAME ?= mo_ufshc
export DESIGN_NICKNAME ?= $(DESIGN_NAME)
export SYNTH_NETLIST_FILES ?= $(PROJECT_DIR)/build/synth/$(DESIGN_NAME)/netlist.v
export VERILOG_FILES = $(SYNTH_NETLIST_FILES)
export SDC_FILE = $(SYN_DIR)/constraints.sdc

# MACROS
# Every macro that the RAM wrappers can pick, so any configuration places.
MACROS = fakeram7_256x256 fakeram_256x128 fakeram_256x64 fakeram7_256x32 fakeram7_256x34 \
  fakeram7_128x64 fakeram7_2048x39 fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46
export ADDITIONAL_LEFS = $(foreach macro,$(MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY = fake.*
export MACRO_PLACE_HALO = 2 2
# Pin columns of the macros go between M5 tracks before rows are cut.
export POST_MACRO_PLACE_TCL = $(SYN_DIR)/macro_snap.tcl

# CORNERS
# The macros have one corner only, so both corners read the same macro models.
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export POST_FINAL_REPORT_TCL = $(SYN_DIR)/corner_slack.tcl

# FLOORPLAN AND PLACEMENT
# A unit laid out alone carries its wide internal ports to the die edge, which
# at 40% utilization has too few positions for pins on every second track.
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks
export CORE_UTILIZATION ?= 40
export PLACE_DENSITY ?= 0.60

# The reset port gets its delays once placement has buffered the reset net.
export PRE_CTS_TCL = $(SYN_DIR)/reset_delays.tcl

# UNIT SETTINGS: MO_DMA, MO_LINK AND MO_TM
# mo_tm lays out with the common settings above. mo_dma has 59 register file
# macros, and two of them were left with vias on the first M5 track inside
# their pin column, so routing keeps V4 off that track. The link top's first
# layout left the same fault at one of its eight macros.
ifneq ($(filter mo_dma mo_link,$(DESIGN_NAME)),)
export PRE_DETAIL_ROUTE_TCL = $(SYN_DIR)/macro_pin_keepout.tcl
endif
ifeq ($(DESIGN_NAME),mo_dma)
# Hold repair ends 10 ps above zero, because routed wires to the macro data
# pins took up to 3.4 ps of the hold slack that repair had left.
export HOLD_SLACK_MARGIN = 10
endif

# MO_RX, MO_CPL AND MO_LINK MACROS
# The fakeregfile_128x64 macros bring every signal pin out in one M4 column on
# a vertical edge, beside the macro's own M4 straps. With a 2 um halo the placer
# left that column 2.5 to 2.7 um from the next macro, and in that channel the
# router left M4 spacing faults against the straps. The horizontal halo is
# therefore 8 um for these units and for the link top, which tiles its two
# buffers from the same macro.
ifneq ($(filter mo_rx mo_cpl mo_link,$(DESIGN_NAME)),)
export MACRO_PLACE_HALO = 8 2
endif
