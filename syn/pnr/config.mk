# ============================================================================
# config.mk : flow settings of the layouts on IHP SG13G2
# ============================================================================
# The caller sets PNR_UNIT and SYNTH_NETLIST_FILES, the unit's synthesized
# netlist. Everything else is taken from the unit table.
PNR_CONFIG_DIR := $(dir $(lastword $(MAKEFILE_LIST)))
include $(PNR_CONFIG_DIR)units.mk

ifeq ($(call pnr_top,$(PNR_UNIT)),)
  $(error PNR_UNIT '$(PNR_UNIT)' is not in units.mk)
endif

export PLATFORM        = ihp-sg13g2
export PNR_UNIT
export PNR_ASYNC_PORTS := $(call pnr_async,$(PNR_UNIT))
export DESIGN_NAME    := $(call pnr_top,$(PNR_UNIT))
export DESIGN_NICKNAME = $(PNR_UNIT)
export SDC_FILE        = $(abspath $(PNR_CONFIG_DIR)../../$(call pnr_sdc,$(PNR_UNIT)))

# ----------------------------------------------------------------------------
# Corners
# ----------------------------------------------------------------------------
export CORNERS           = slow fast
export HOLD_SLACK_MARGIN = 0.2

# The whole block has a clock tree about 1.5 ns deep at the slow corner, so
# hold repair at the macro read pins inserts several delay cells on paths
# that start 9.4 ns into the period. Repair keeps 0.5 ns of setup slack on
# them, which detailed routing would otherwise take.
ifeq ($(call pnr_top,$(PNR_UNIT)),sm_top)
  export SETUP_SLACK_MARGIN = 0.5
endif

# ----------------------------------------------------------------------------
# Floorplan
# ----------------------------------------------------------------------------
# The power ring needs a core of about 100 um on a side, so units that are
# smaller than that get a fixed die instead of a utilization.
ifneq ($(call pnr_util,$(PNR_UNIT)),)
  export CORE_UTILIZATION := $(call pnr_util,$(PNR_UNIT))
else
  export DIE_AREA         = 0 0 180 180
  export CORE_AREA        = 20 20 160 160
endif
export PLACE_DENSITY     = 0.60

# ----------------------------------------------------------------------------
# Finishing
# ----------------------------------------------------------------------------
# Fill cells only, because the decap cells break rule M1.b in the kit's DRC.
export FILL_CELLS        = sg13g2_fill_1 sg13g2_fill_2
