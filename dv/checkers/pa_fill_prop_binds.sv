// ============================================================================
// pa_fill_prop_binds.sv : property checker binds for the fill path
// ============================================================================

bind pa_fill_path pa_fill_prop_chk u_pa_fill_prop_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .flush      (frame.flush),
    .rd_grant   (u_axi_rd.grant),
    .rd_open    (u_axi_rd.id_open),
    .arvalid    (axi.arvalid),
    .arready    (axi.arready),
    .arid       (axi.arid),
    .arlen      (axi.arlen),
    .rvalid     (axi.rvalid),
    .rready     (axi.rready),
    .rid        (axi.rid),
    .rlast      (axi.rlast),
    .tile_valid (tile_rd.rsp_valid),
    .tile_tag   (tile_rd.rsp_tag),
    .tile_last  (tile_rd.rsp_last),
    .alloc      (hdr_lk.lk_valid && hdr_lk.lk_ready),
    .alloc_entry(hdr_lk.lk_entry),
    .alloc_slot (fill_req.data.slot),
    .res_valid  (hdr_lk.res_valid),
    .res_entry  (hdr_lk.res_entry),
    .res_err    (hdr_lk.res_err),
    .pop        (ring.head_pop),
    .pop_slot   (ring.head_slot)
);
