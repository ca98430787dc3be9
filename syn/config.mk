# Layout flow settings on ASAP7; KP_BUILD picks full or minimal, KP_TOP a unit

KP_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)
KP_BUILD ?= full
KP_TOP ?= kp_top
KP_MACROS := fakeram7_2048x39 fakeram7_256x32 fakeregfile_128x64 fakeregfile_64x64

export DESIGN_NAME = $(KP_TOP)
export DESIGN_NICKNAME = $(KP_TOP)_$(KP_BUILD)
export PLATFORM = asap7

export VERILOG_FILES = $(addprefix $(KP_ROOT)/,$(shell cd $(KP_ROOT) && mk/list_files.sh rtl/$(KP_BUILD).f))
export VERILOG_INCLUDE_DIRS = $(KP_ROOT)/rtl
export SDC_FILE = $(KP_ROOT)/syn/constraints.sdc

# The parameters of KP_TOP in the build, as synthesis takes them
include $(KP_ROOT)/syn/units.mk
export VERILOG_TOP_PARAMS = $(subst =, ,$(call top_params,$(KP_BUILD),$(KP_TOP)))

# Macros, at both corners
export ADDITIONAL_LEFS = $(foreach macro,$(KP_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(KP_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export GDS_ALLOW_EMPTY = fake.*

# A memory macro's 200 or so pins are all on one edge, and with 2 um halos two
# facing macros left the router too narrow a channel to reach them.
export MACRO_PLACE_HALO = 4 4

# Floorplan, with room left for hold buffers
export CORE_UTILIZATION = 30
export PLACE_DENSITY = 0.60

# A unit laid out alone brings every net to its neighbours out as a pin, up to
# 11,812 of them on kp_rob, which is more than a core this small has places for
# on one layer pair. Pins therefore take every track of M4 to M7.
export IO_PLACER_H = M4 M6
export IO_PLACER_V = M5 M7
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks

# Macro pins between M5 tracks
export POST_MACRO_PLACE_TCL = $(KP_ROOT)/syn/macro_pins.tcl

# Hold repair after the clock tree
export POST_CTS_TCL = $(KP_ROOT)/syn/cts_hold.tcl

# The channel's detailed route took 6.5 ps of hold from a one-gate path that
# the repair after global route had left at 5.9 ps, so it repairs to 10 ps
ifeq ($(KP_TOP),kp_channel)
export HOLD_SLACK_MARGIN = 10
endif

# The histogram unit is nearly all memory macros, and at 30% the minimal
# build's 96 of them spread over a 1 mm die. The read mux of a bank and the
# register port then crossed so much wire that they missed setup at WC by 113
# ps, so its die is sized for a utilization of 55%.
ifeq ($(KP_TOP),kp_hist)
export CORE_UTILIZATION = 55
endif

# The detailed routes take up to about 14 ps of hold from a few short paths
# into macro pins and between neighbouring registers, which the repair on the
# global routes cannot see, so these units repair to a margin. The full forest
# needs 25 ps, since at 10 ps two write-data pins of its table macros still
# missed hold at BC by 4.4 ps.
ifneq ($(filter kp_csr kp_rob,$(KP_TOP)),)
export HOLD_SLACK_MARGIN = 10
endif
ifeq ($(KP_TOP)_$(KP_BUILD),kp_tree_full)
export HOLD_SLACK_MARGIN = 25
endif

# The forest and the trace unit are laid out with the router's seed at 2.
# With the default seed the forest once left 12 violations at the pin edge of
# one table macro.
ifneq ($(filter kp_tree kp_wave,$(KP_TOP)),)
export OR_SEED = 2
endif

# The full channel is placed denser, so that its clock tree is shorter and the
# early and late clock at the reference register lie closer together. At 0.60
# that gap left the path from host_valid to host_ready 4.6 ps short of hold at
# BC, and one more hold buffer on it breaks setup at WC.
ifeq ($(KP_TOP)_$(KP_BUILD),kp_channel_full)
export PLACE_DENSITY = 0.70
endif

# Per-corner slack, routing and port-delay figures once the layout is finished
export POST_FINAL_REPORT_TCL = $(KP_ROOT)/syn/signoff.tcl
