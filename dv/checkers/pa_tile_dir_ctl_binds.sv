// ============================================================================
// pa_tile_dir_ctl_binds.sv : checker bind for the directory control
// ============================================================================

bind pa_tile_dir_ctl pa_tile_dir_ctl_chk #(
    .PREF_COUNT_W(PrefCountW)
) u_pa_tile_dir_ctl_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .flush        (flush),
    .discard      (discard),
    .alloc        (alloc),
    .alloc_ticket (alloc_ticket),
    .next_ticket  (next_ticket),
    .next_plus_one(next_plus_one),
    .next_plus_two(next_plus_two),
    .dbg_req_valid(dbg_req_valid),
    .dbg_req_ready(dbg_req_ready),
    .dbg_rsp_valid(dbg_rsp_valid),
    .dbg_pending  (dbg_pending),
    .dbg_queued   (dbg_queued),
    .dbg_push     (dbg_push),
    .dbg_rsp      (dbg_rsp),
    .pref_count   (pref_count),
    .pref_up      (pref_up),
    .pref_down    (pref_down)
);
