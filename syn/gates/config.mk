# ============================================================================
# config.mk : reduced-build synthesis for the gate-level tests
# ============================================================================

# The settings of make synth, with the reduced configuration defined for the
# slang front end and a flow variant of its own, so that the results never
# land in the folders of the full-size runs.
PA_SYNTH_TOP ?= pa_lsr_top

include $(abspath $(dir $(lastword $(MAKEFILE_LIST)))../config.mk)

export VERILOG_DEFINES = -D PA_REDUCED
export FLOW_VARIANT    = $(PA_SYNTH_TOP)_reduced
