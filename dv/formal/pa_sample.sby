# ============================================================================
# pa_sample.sby : bounded in-order service of queued quads
# ============================================================================

[tasks]
order
bound
reach

[options]
order: mode bmc
order: depth 20
bound: mode bmc
bound: depth 48
reach: mode cover
reach: depth 16

[engines]
order: abc bmc3
bound: abc bmc3
reach: smtbmc yices

[script]
read_slang --no-synthesis-define -D FORMAL --top pa_sample_fv -f rtl/pa_lib.f -f rtl/pa_cache.f rtl/pa_pkg.sv rtl/pa_frame_if.sv rtl/pa_fill_done_if.sv rtl/pa_pix_if.sv rtl/pa_quad_if.sv dv/checkers/pa_sample_prop_chk.sv dv/formal/pa_sample_fv.sv
prep -top pa_sample_fv
order: chformal -remove c:u_prop.a_quad_served
bound: chformal -remove c:u_prop.a_quad_in_order

[files]
rtl rtl
dv/checkers dv/checkers
dv/formal dv/formal
