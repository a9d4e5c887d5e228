# ============================================================================
# pa_tile_dir.sby : directory victim eligibility proof
# ============================================================================

[tasks]
prove
reach

[options]
prove: mode prove
prove: depth 2
reach: mode bmc
reach: depth 24

[engines]
prove: smtbmc bitwuzla
reach: abc bmc3

[script]
prove: read_slang --no-synthesis-define -D FORMAL -D PA_CACHE_SLOTS=32 --top pa_tile_dir_fv -f rtl/pa_lib.f -f rtl/pa_cache.f rtl/pa_pkg.sv rtl/pa_frame_if.sv rtl/pa_fill_done_if.sv rtl/pa_fill_req_if.sv rtl/pa_pref_if.sv rtl/pa_quad_if.sv dv/checkers/pa_tile_dir_prop_chk.sv dv/formal/pa_tile_dir_fv.sv
reach: read_slang --no-synthesis-define -D FORMAL -D PA_REACH -D PA_CACHE_SLOTS=32 --top pa_tile_dir_fv -f rtl/pa_lib.f -f rtl/pa_cache.f rtl/pa_pkg.sv rtl/pa_frame_if.sv rtl/pa_fill_done_if.sv rtl/pa_fill_req_if.sv rtl/pa_pref_if.sv rtl/pa_quad_if.sv dv/checkers/pa_tile_dir_prop_chk.sv dv/formal/pa_tile_dir_fv.sv
prep -top pa_tile_dir_fv
flatten
reach: chformal -remove c:u_prop.*
# Slot fields, the set copy and the request registers are read only after
# they are written, so they start from zero rather than from any value.
setundef -zero -init w:u_half.u_slots.g_way*.u_way.st_tag w:u_half.u_slots.g_way*.u_way.st_ticket w:u_half.u_slots.g_way*.u_way.st_pin w:u_half.u_slots.g_way*.u_way.st_stamp w:u_half.u_slots.g_way*.u_way.st_pf_fill
setundef -zero -init w:u_half.u_slots.g_way*.u_way.read_way w:u_half.u_queue.queue* w:u_half.u_queue.r_req w:u_half.u_write.w_req w:u_half.u_write.w_tag w:u_half.u_write.last_tag
# Split word-wide cells so that bits outside the cone of the assertions,
# such as the debug readback, are removed.
memory_map
opt -full
splitcells
opt_clean

[files]
rtl rtl
dv/checkers dv/checkers
dv/formal dv/formal
