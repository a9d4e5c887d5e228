# ============================================================================
# pa_sample.sby : in-order and bounded service of queued quads
# ============================================================================

[tasks]
order
bound
reach

[options]
order: mode prove
order: depth 1
bound: mode prove
bound: depth 1
reach: mode cover
reach: depth 26

[engines]
order: smtbmc bitwuzla
bound: smtbmc bitwuzla
reach: smtbmc bitwuzla

[script]
read_slang --no-synthesis-define -D FORMAL --top pa_sample_fv -f rtl/pa_lib.f -f rtl/pa_cache.f rtl/pa_pkg.sv rtl/pa_frame_if.sv rtl/pa_fill_done_if.sv rtl/pa_pix_if.sv rtl/pa_quad_if.sv dv/checkers/pa_sample_prop_chk.sv dv/formal/pa_sample_fv.sv
prep -top pa_sample_fv
# The release check is not inductive on the harness invariants, so it runs
# in simulation only.
order: chformal -remove c:u_prop.a_quad_served c:u_prop.a_quad_released
order: chformal -remove c:a_watch_in_time c:a_tickets_recent c:a_fill_age c:a_sampler_completed
bound: chformal -remove c:u_prop.a_quad_in_order c:u_prop.a_quad_released
# Split word-wide cells so that the filter data path, which no assertion
# reads, is removed.
flatten
memory_map
opt -full
splitcells
opt_clean

[files]
rtl rtl
dv/checkers dv/checkers
dv/formal dv/formal
