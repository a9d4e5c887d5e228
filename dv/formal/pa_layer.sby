# ============================================================================
# pa_layer.sby : layer reads in flight per tag
# ============================================================================

[tasks]
prove
reach

[options]
prove: mode prove
prove: depth 1
reach: mode cover
reach: depth 40

[engines]
prove: smtbmc bitwuzla
reach: smtbmc yices

[script]
read_slang --no-synthesis-define -D FORMAL --top pa_layer_fv -f rtl/pa_lib.f rtl/pa_pkg.sv rtl/pa_frame_if.sv rtl/pa_layer_if.sv rtl/pa_rd_if.sv rtl/pa_layer_fetch.sv dv/checkers/pa_layer_fetch_chk.sv dv/formal/pa_layer_fv.sv
prep -top pa_layer_fv
# The FIFO data is read by no assertion, so it is removed before the RAMs
# are mapped to flops.
flatten
opt_clean
memory_map
opt -full
splitcells
opt_clean

[files]
rtl rtl
dv/checkers dv/checkers
dv/formal dv/formal
