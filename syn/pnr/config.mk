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

# The directory, its half, the parts of the directory and the tile store are
# built at the reduced configuration, whose smaller slot count shrinks their
# state and banks. Set PA_PNR_REDUCED to 0 or 1 to override the default of a
# unit.
PA_PNR_REDUCED_UNITS := pa_tile_dir_flat pa_tile_dir_half_flat pa_tile_store_flat \
  pa_tile_dir_fill_flat pa_tile_dir_queue_flat pa_tile_dir_set_flat pa_tile_dir_way_flat \
  pa_tile_dir_read_flat pa_tile_dir_write_flat
PA_PNR_REDUCED       ?= $(if $(filter $(PA_PNR_UNIT),$(PA_PNR_REDUCED_UNITS)),1,0)
ifeq ($(PA_PNR_REDUCED),1)
  export VERILOG_DEFINES = -D PA_REDUCED
endif

# ============================================================================
# Floorplan and placement
# ============================================================================
# The shared units have about 3,900 ports. At 40 % their pins fill nine of
# every ten edge slots and global routing overflows at the die edge, so they
# get a larger die.
ifeq ($(PA_PNR_UNIT),pa_shared_flat)
  PA_PNR_UTILIZATION ?= 20
endif

# The AXI engine, the two debug units, the directory's control and write
# stage and the scan-ahead walk have 850 to 2,010 port bits on less than
# 500 um2 of cells. Their dies are sized so that the pins fill about six of
# every ten edge slots, as for the shared units at 20 %.
ifneq ($(filter $(PA_PNR_UNIT),pa_axi_rd_flat pa_cache_dbg_flat pa_tile_dir_ctl_flat \
  pa_scan_walk_flat),)
  PA_PNR_UTILIZATION ?= 8
endif
ifneq ($(filter $(PA_PNR_UNIT),pa_dbg_route_flat pa_tile_dir_write_flat),)
  PA_PNR_UTILIZATION ?= 12
endif
# The row extract of the decoder has 2,540 port bits, which overflow the 2,412
# edge slots of its 40 % die.
ifeq ($(PA_PNR_UNIT),pa_decomp_row_flat)
  PA_PNR_UTILIZATION ?= 14
endif
PA_PNR_UTILIZATION ?= 40

# The tile store's clock reaches its 48 macros through 7 buffer levels
# against 3 on the other units. With the default 150 ps of launching clock
# latency, hold repair found 4,206 macro input pins short by up to 519 ps
# and stopped at its buffer limit. The store's ports carry 600 ps, which
# stays below the tree latency that the failing run's hold slack implies
# (about 670 ps).
ifeq ($(PA_PNR_UNIT),pa_tile_store_flat)
  export PA_PNR_PORT_LATENCY = 600
endif

export CORE_UTILIZATION = $(PA_PNR_UTILIZATION)
export PLACE_DENSITY    = 0.60

# ============================================================================
# Timing repair and routing
# ============================================================================
# Repair aims past zero, because the post-route parasitics differ from the
# global-route estimate that the last repair sees.
export SETUP_SLACK_MARGIN = 30
export HOLD_SLACK_MARGIN  = 10
