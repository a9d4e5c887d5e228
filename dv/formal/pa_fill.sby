# ============================================================================
# pa_fill.sby : tile reads return once and complete in ticket order
# ============================================================================

[tasks]
prove
reach
busy

[options]
prove: mode prove
reach: mode cover
reach: depth 24
busy: mode prove
# A failed proof keeps only the engine's AIGER witness, because yosys-witness
# cannot convert it for this harness and would turn the failure into an error.
prove: aigsmt none
busy: aigsmt none

[engines]
prove: abc pdr
reach: smtbmc yices
busy: abc pdr

[script]
~busy: read_slang --no-synthesis-define -D FORMAL --top pa_fill_fv -f rtl/pa_lib.f rtl/pa_pkg.sv rtl/pa_axi_if.sv rtl/pa_rd_if.sv rtl/pa_fill_req_if.sv rtl/pa_frame_if.sv rtl/pa_hdr_if.sv rtl/pa_ring_if.sv rtl/pa_axi_rd.sv rtl/pa_fill_ring.sv dv/checkers/pa_fill_prop_chk.sv dv/checkers/pa_axi_rd_chk.sv dv/formal/pa_fill_fv.sv
busy: read_slang --no-synthesis-define -D FORMAL --top pa_fill_fv -G ANY_TAG=1 -f rtl/pa_lib.f rtl/pa_pkg.sv rtl/pa_axi_if.sv rtl/pa_rd_if.sv rtl/pa_fill_req_if.sv rtl/pa_frame_if.sv rtl/pa_hdr_if.sv rtl/pa_ring_if.sv rtl/pa_axi_rd.sv rtl/pa_fill_ring.sv dv/checkers/pa_fill_prop_chk.sv dv/checkers/pa_axi_rd_chk.sv dv/formal/pa_fill_fv.sv
prep -top pa_fill_fv

[files]
rtl rtl
dv/checkers dv/checkers
dv/formal dv/formal
