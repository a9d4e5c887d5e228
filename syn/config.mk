# ============================================================================
# config.mk : OpenROAD flow configuration on ASAP7
# ============================================================================

PA_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))..)

# ============================================================================
# Design
# ============================================================================
# PA_SYNTH_TOP selects the synthesized top: pa_lsr_top, pa_eye_flat (one eye
# behind flat ports) or pa_shared_flat (the register file and display timing).
PA_SYNTH_TOP ?= pa_lsr_top

# Nested -f lists are expanded here, because the flow passes slang a flat
# file list and runs from its own folder.
PA_RTL_FILES := $(shell cd $(PA_ROOT) && awk ' \
  function expand(list,    line) { \
    while ((getline line < list) > 0) { \
      if (line ~ /^-f /) { expand(substr(line, 4)) } \
      else if (line ~ /[^ ]/) { print line } \
    } \
    close(list) \
  } \
  BEGIN { expand("rtl/pa_lsr_top.f") }')

export PLATFORM        = asap7
export DESIGN_NAME     = $(PA_SYNTH_TOP)
export DESIGN_NICKNAME = paita_lsr
export FLOW_VARIANT    = $(PA_SYNTH_TOP)

export VERILOG_FILES = $(addprefix $(PA_ROOT)/,$(PA_RTL_FILES)) \
                       $(PA_ROOT)/syn/pa_eye_flat.sv \
                       $(PA_ROOT)/syn/pa_shared_flat.sv
export SDC_FILE      = $(PA_ROOT)/syn/constraints.sdc

# ============================================================================
# Synthesis
# ============================================================================
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS         = -noabc
export SYNTH_HIERARCHICAL = 0
export SYNTH_CANONICALIZE_TCL = $(PA_ROOT)/syn/keep_units.tcl
export ADDER_MAP_FILE     :=

# ============================================================================
# Macros and corners
# ============================================================================
PA_MACRO_NAMES = fakeram7_2048x39 fakeram7_256x256 fakeram7_64x256 \
                 fakeram_256x128 fakeram_256x64 fakeram7_128x64 \
                 fakeram7_256x34 fakeram7_256x32 fakeram_512x8 \
                 fakeram_32x46 fakeram7_64x28 fakeram7_64x25 \
                 fakeram_64x22 fakeram7_64x21 fakeram_64x20 \
                 fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46

export ADDITIONAL_LEFS = $(foreach macro,$(PA_MACRO_NAMES),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(PA_MACRO_NAMES),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)

export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# ============================================================================
# Floorplan
# ============================================================================
export CORE_UTILIZATION = 40
export PLACE_DENSITY    = 0.60
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY  = fake.*
