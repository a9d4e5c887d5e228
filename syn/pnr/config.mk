# ============================================================================
# config.mk : OpenROAD layout configuration per unit on ASAP7
# ============================================================================

# ============================================================================
# Unit
# ============================================================================
# PA_PNR_UNIT selects the laid-out block: pa_shared_flat or one of the eye
# unit wrappers in this folder. Synthesis settings, macros, corners and the
# constraints are those of the synthesis configuration.
PA_PNR_UNIT  ?= pa_shared_flat
PA_SYNTH_TOP := $(PA_PNR_UNIT)

include $(abspath $(dir $(lastword $(MAKEFILE_LIST)))../config.mk)

export VERILOG_FILES += $(sort $(wildcard $(PA_ROOT)/syn/pnr/pa_*_flat.sv))

# ============================================================================
# Floorplan and placement
# ============================================================================
# The shared units have about 3,900 ports. At 40 % their pins fill nine of
# every ten edge slots and global routing overflows at the die edge, so they
# get a larger die.
ifeq ($(PA_PNR_UNIT),pa_shared_flat)
  PA_PNR_UTILIZATION ?= 20
endif
PA_PNR_UTILIZATION ?= 40

export CORE_UTILIZATION = $(PA_PNR_UTILIZATION)
export PLACE_DENSITY    = 0.60

# ============================================================================
# Timing repair and routing
# ============================================================================
# Repair aims past zero, because the post-route parasitics differ from the
# global-route estimate that the last repair sees.
export SETUP_SLACK_MARGIN = 30
export HOLD_SLACK_MARGIN  = 10
