# Parameters of the shipped builds, and of each unit as kp_top instantiates it

KP_DEFS := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))../rtl/kp_defs.vh)
kp_define = $(shell sed -n 's/^`define $(1)  *\([0-9][0-9]*\).*/\1/p' $(KP_DEFS))

KP_TIME_LAG_VALUE := $(call kp_define,KP_TIME_LAG)
KP_TREE_TRIGGER_LAG := $(shell echo $$(( $(call kp_define,KP_TRIG_LAG) + 1 )))

BUILD_PARAMS.full :=
BUILD_PARAMS.minimal := ENABLE_WAVE=0 ENABLE_PSD_MAP=0 ENABLE_COINC=0 ENABLE_FIT=0

# Units whose parameters kp_top sets
SHIPPED_PARAMS.full.kp_csr := ENABLE_WAVE=1 ENABLE_PSD_MAP=1 ENABLE_COINC=1 ENABLE_FIT=1 \
    TIME_LAG=$(KP_TIME_LAG_VALUE)
SHIPPED_PARAMS.full.kp_channel := ENABLE_FIT=1
SHIPPED_PARAMS.full.kp_tree := ENABLE_FIT=1 TRIGGER_LAG=$(KP_TREE_TRIGGER_LAG)
SHIPPED_PARAMS.full.kp_hist := ENABLE_PSD_MAP=1
SHIPPED_PARAMS.minimal.kp_csr := ENABLE_WAVE=0 ENABLE_PSD_MAP=0 ENABLE_COINC=0 ENABLE_FIT=0 \
    TIME_LAG=$(KP_TIME_LAG_VALUE)
SHIPPED_PARAMS.minimal.kp_channel := ENABLE_FIT=0
SHIPPED_PARAMS.minimal.kp_tree := ENABLE_FIT=0 TRIGGER_LAG=$(KP_TREE_TRIGGER_LAG)
SHIPPED_PARAMS.minimal.kp_hist := ENABLE_PSD_MAP=0

# kp_rob, kp_dma, kp_rate and kp_led take their defaults in both builds, so
# their minimal build is the same as the full one. The minimal build leaves
# out kp_coinc and kp_wave, and the targets of that build refuse them.
UNITS_LEFT_OUT.full :=
UNITS_LEFT_OUT.minimal := kp_coinc kp_wave

# Units that make pnr lays out for each build, the longest first. The minimal
# build lays out only the units whose parameters differ from the full build's,
# since the others are the same design in both.
LAYOUT_UNITS.full := kp_tree kp_hist kp_channel kp_csr kp_rob kp_dma kp_rate kp_led kp_wave kp_coinc
LAYOUT_UNITS.minimal := $(foreach unit,$(filter-out $(UNITS_LEFT_OUT.minimal),$(LAYOUT_UNITS.full)), \
    $(if $(filter-out $(SHIPPED_PARAMS.full.$(unit)),$(SHIPPED_PARAMS.minimal.$(unit)))$(filter-out $(SHIPPED_PARAMS.minimal.$(unit)),$(SHIPPED_PARAMS.full.$(unit))),$(unit)))

# Parameters of TOP in a build: the build's own on kp_top, the shipped ones on
# a unit, each replaced by a parameter of the same name in UNIT_PARAMS
param_names = $(foreach param,$(1),$(firstword $(subst =, ,$(param))))
shipped_params = $(if $(filter kp_top,$(2)),$(BUILD_PARAMS.$(1)),$(SHIPPED_PARAMS.$(1).$(2)))
top_params = $(filter-out $(addsuffix =%,$(call param_names,$(UNIT_PARAMS))),$(call shipped_params,$(1),$(2))) \
    $(UNIT_PARAMS)
unit_refusal = $(if $(filter $(2),$(UNITS_LEFT_OUT.$(1))),$(2) is not part of the $(1) build)
