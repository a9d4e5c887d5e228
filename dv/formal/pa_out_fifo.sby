# ============================================================================
# pa_out_fifo.sby : output FIFO frame ownership proof
# ============================================================================

[tasks]
prove
reach
wrap_short

[options]
prove: mode prove
reach: mode cover
reach: depth 40
wrap_short: mode bmc
wrap_short: depth 28

[engines]
prove: abc pdr
reach: smtbmc yices
wrap_short: abc bmc3

[script]
prove: read_slang --no-synthesis-define -D FORMAL --top pa_out_fifo_fv -f rtl/pa_lib.f rtl/pa_pkg.sv rtl/pa_out_if.sv rtl/pa_frame_if.sv rtl/pa_disp_if.sv rtl/pa_stream_if.sv rtl/pa_out_fifo.sv dv/checkers/pa_out_fifo_prop_chk.sv dv/checkers/pa_ctrl_prop_binds.sv dv/formal/pa_out_fifo_fv.sv
reach: read_slang --no-synthesis-define -D FORMAL --top pa_out_fifo_fv -f rtl/pa_lib.f rtl/pa_pkg.sv rtl/pa_out_if.sv rtl/pa_frame_if.sv rtl/pa_disp_if.sv rtl/pa_stream_if.sv rtl/pa_out_fifo.sv dv/checkers/pa_out_fifo_prop_chk.sv dv/checkers/pa_ctrl_prop_binds.sv dv/formal/pa_out_fifo_fv.sv
wrap_short: read_slang --no-synthesis-define -D FORMAL --top pa_out_fifo_fv -G WRAP=1 -G FRAME_MIN=2 -f rtl/pa_lib.f rtl/pa_pkg.sv rtl/pa_out_if.sv rtl/pa_frame_if.sv rtl/pa_disp_if.sv rtl/pa_stream_if.sv rtl/pa_out_fifo.sv dv/checkers/pa_out_fifo_prop_chk.sv dv/checkers/pa_ctrl_prop_binds.sv dv/formal/pa_out_fifo_fv.sv
prep -top pa_out_fifo_fv
# Both clocks are gated from one formal clock. The RAMs become flops first,
# so that formalff can turn every gate into a clock enable.
memory_map
opt_clean
formalff -declockgate

[files]
rtl rtl
dv/checkers dv/checkers
dv/formal dv/formal
