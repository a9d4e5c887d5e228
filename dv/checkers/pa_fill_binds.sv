// ============================================================================
// pa_fill_binds.sv : checker binds for the fill path
// ============================================================================

bind pa_axi_rd pa_axi_rd_chk u_pa_axi_rd_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .arvalid  (axi.arvalid),
    .arready  (axi.arready),
    .araddr   (axi.araddr),
    .arid     (axi.arid),
    .arlen    (axi.arlen),
    .arsize   (axi.arsize),
    .arburst  (axi.arburst),
    .rvalid   (axi.rvalid),
    .rready   (axi.rready),
    .rid      (axi.rid),
    .rlast    (axi.rlast),
    .req_valid(req_valid),
    .req_ready(req_ready),
    .req_tag  (req_tag),
    .rsp_valid(rsp_valid),
    .busy     (busy)
);

bind pa_fill_ring pa_fill_ring_chk u_pa_fill_ring_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .flush     (flush),
    .abort     (abort),
    .req_valid (fill_req.valid),
    .req_ready (fill_req.ready),
    .req_data  (fill_req.data),
    .alloc     (alloc),
    .alloc_ptr (alloc_ptr),
    .head_ptr  (head_ptr),
    .used      (used),
    .res_valid (hdr.res_valid),
    .res_entry (hdr.res_entry),
    .res_err   (hdr.res_err),
    .rsp_valid (tile_rsp.rsp_valid),
    .rsp_entry (rsp_entry),
    .rsp_last  (tile_rsp.rsp_last),
    .head_valid(ring.head_valid),
    .head_pop  (ring.head_pop),
    .rd_en     (ring.rd_en)
);

bind pa_hdr_cache pa_hdr_cache_chk u_pa_hdr_cache_chk (
    .clk(clk),
    .rst_n(rst_n),
    .flush(flush),
    .abort(abort),
    .lk_valid(lk.lk_valid),
    .lk_ready(lk.lk_ready),
    .lk_entry(lk.lk_entry),
    .res_valid(lk.res_valid),
    .res_entry(lk.res_entry),
    .way_hit(way_hit),
    .do_miss(do_miss),
    .do_merge(do_merge),
    .victim_open(way_open[victim_way]),
    .hreq_in_ready(hreq_in_ready),
    .tile_push(tile_push),
    .tile_in_ready(tile_in_ready),
    .fill_valid(hdr_rd.rsp_valid),
    .fill_mshr(fill_mshr),
    .mshr_active(mshr_active),
    .mshr_done(mshr_done),
    .merge_target_ok(mshr_active[hit_mshr] && !mshr_done[hit_mshr] && mshr_line[hit_mshr] == hit_line),
    .dbg_req(dbg.req_valid && dbg.req_ready),
    .dbg_rsp(dbg.rsp_valid),
    .dbg_pending(dbg_pending),
    .stage1_go(lookup_go || do_wake)
);

bind pa_decomp pa_decomp_chk u_pa_decomp_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .flush      (flush),
    .abort      (abort),
    .wr_valid   (u_tile.wr_valid),
    .wr_slot    (u_tile.wr_slot),
    .done_valid (u_tile.done_valid),
    .done_ticket(u_tile.ticket),
    .done_slot  (u_tile.done_slot),
    .head_valid (ring.head_valid),
    .head_pop   (ring.head_pop),
    .rd_en      (ring.rd_en),
    .buf_busy   (u_ctrl.buf_busy),
    .landed0    (u_ctrl.buf_landed[0]),
    .landed1    (u_ctrl.buf_landed[1]),
    .land_valid (land_valid),
    .land_sel   (land_sel)
);
