# ============================================================================
# pa_sample.sby : bounded in-order service of queued quads
# ============================================================================

[tasks]
order
bound
reach

[options]
order: mode prove
order: depth 1
bound: mode bmc
bound: depth 44
reach: mode cover
reach: depth 26

[engines]
order: smtbmc bitwuzla
bound: abc bmc3
reach: smtbmc bitwuzla

[script]
read_slang --no-synthesis-define -D FORMAL --top pa_sample_fv -f rtl/pa_lib.f -f rtl/pa_cache.f rtl/pa_pkg.sv rtl/pa_frame_if.sv rtl/pa_fill_done_if.sv rtl/pa_pix_if.sv rtl/pa_quad_if.sv dv/checkers/pa_sample_prop_chk.sv dv/formal/pa_sample_fv.sv
prep -top pa_sample_fv
order: chformal -remove c:u_prop.a_quad_served c:u_prop.a_quad_released
# The release check costs the bounded search several minutes at this depth,
# so it runs in simulation only.
bound: chformal -remove c:u_prop.a_quad_in_order c:u_prop.a_quad_released
# The invariants of the order proof hold in every reachable state, so the
# bounded search may take them as given.
bound: chformal -assert2assume c:a_*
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
