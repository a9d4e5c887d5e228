// ============================================================================
// pa_tile_rtt_flat.sv : flat-port wrapper of the recent-tile table
// ============================================================================

module pa_tile_rtt_flat
  import pa_pkg::*;
  import pa_cache_pkg::*;
#(
    parameter int unsigned REF_W = 5
) (
    input logic clk_core,
    input logic rst_core_n,

    // ========================================================================
    // Frame control and tickets
    // ========================================================================
    input logic    frame_flush,
    input logic    discard,
    input logic    fill_done_valid,
    input ticket_t dir_issued,

    // ========================================================================
    // Allocation, drain and record references
    // ========================================================================
    input logic    [CACHE_HALVES-1:0]                  allocate,
    input rtt_id_t [CACHE_HALVES-1:0]                  victim,
    input logic    [CACHE_HALVES-1:0][   TILE_X_W-1:0] req_tx,
    input logic    [CACHE_HALVES-1:0][   TILE_Y_W-1:0] req_ty,
    input seq_t    [CACHE_HALVES-1:0]                  miss_seq,
    input logic    [CACHE_HALVES-1:0]                  drain,
    input rtt_id_t [CACHE_HALVES-1:0]                  drain_idx,
    input logic    [CACHE_HALVES-1:0][RTT_ENTRIES-1:0] push_mask,
    input logic    [CACHE_HALVES-1:0][RTT_ENTRIES-1:0] pop_mask,
    input seq_t                                        pop_seq,

    // ========================================================================
    // Directory lookup results
    // ========================================================================
    input logic       [CACHE_HALVES-1:0] dir_rsp_valid,
    input rtt_id_t    [CACHE_HALVES-1:0] dir_rsp_id,
    input half_addr_t [CACHE_HALVES-1:0] dir_rsp_addr,
    input ticket_t    [CACHE_HALVES-1:0] dir_rsp_ticket,
    input logic       [CACHE_HALVES-1:0] dir_rsp_pending,

    // ========================================================================
    // Table state
    // ========================================================================
    output ticket_t                                                      completed,
    output logic       [CACHE_HALVES-1:0][RTT_ENTRIES-1:0]               rtt_valid,
    output logic       [CACHE_HALVES-1:0][RTT_ENTRIES-1:0]               rtt_ready,
    output logic       [CACHE_HALVES-1:0][RTT_ENTRIES-1:0]               rtt_pending,
    output logic       [CACHE_HALVES-1:0][RTT_ENTRIES-1:0]               rtt_recent,
    output logic       [CACHE_HALVES-1:0][RTT_ENTRIES-1:0][TILE_X_W-1:0] rtt_tx,
    output logic       [CACHE_HALVES-1:0][RTT_ENTRIES-1:0][TILE_Y_W-1:0] rtt_ty,
    output half_addr_t [CACHE_HALVES-1:0][RTT_ENTRIES-1:0]               rtt_addr,
    output ticket_t    [CACHE_HALVES-1:0][RTT_ENTRIES-1:0]               rtt_ticket,
    output seq_t       [CACHE_HALVES-1:0][RTT_ENTRIES-1:0]               rtt_seq,
    output logic       [CACHE_HALVES-1:0][RTT_ENTRIES-1:0][   REF_W-1:0] rtt_refs
);

  logic       [TILE_X_W-1:0] tx_entry    [CACHE_HALVES][RTT_ENTRIES];
  logic       [TILE_Y_W-1:0] ty_entry    [CACHE_HALVES][RTT_ENTRIES];
  half_addr_t                addr_entry  [CACHE_HALVES][RTT_ENTRIES];
  ticket_t                   ticket_entry[CACHE_HALVES][RTT_ENTRIES];
  seq_t                      seq_entry   [CACHE_HALVES][RTT_ENTRIES];
  logic       [   REF_W-1:0] refs_entry  [CACHE_HALVES][RTT_ENTRIES];

  // ==========================================================================
  // Port ties
  // ==========================================================================
  for (genvar h = 0; h < CACHE_HALVES; h++) begin : g_half
    for (genvar e = 0; e < RTT_ENTRIES; e++) begin : g_entry
      assign rtt_tx[h][e]     = tx_entry[h][e];
      assign rtt_ty[h][e]     = ty_entry[h][e];
      assign rtt_addr[h][e]   = addr_entry[h][e];
      assign rtt_ticket[h][e] = ticket_entry[h][e];
      assign rtt_seq[h][e]    = seq_entry[h][e];
      assign rtt_refs[h][e]   = refs_entry[h][e];
    end
  end

  // ==========================================================================
  // Recent-tile table
  // ==========================================================================
  pa_tile_rtt #(
      .REF_W(REF_W)
  ) u_table (
      .clk        (clk_core),
      .rst_n      (rst_core_n),
      .flush      (frame_flush),
      .discard    (discard),
      .done_valid (fill_done_valid),
      .issued     (dir_issued),
      .allocate   (allocate),
      .victim     (victim),
      .req_tx     (req_tx),
      .req_ty     (req_ty),
      .miss_seq   (miss_seq),
      .drain      (drain),
      .drain_idx  (drain_idx),
      .push_mask  (push_mask),
      .pop_mask   (pop_mask),
      .pop_seq    (pop_seq),
      .rsp_valid  (dir_rsp_valid),
      .rsp_id     (dir_rsp_id),
      .rsp_addr   (dir_rsp_addr),
      .rsp_ticket (dir_rsp_ticket),
      .rsp_pending(dir_rsp_pending),
      .completed  (completed),
      .rtt_valid  (rtt_valid),
      .rtt_ready  (rtt_ready),
      .rtt_pending(rtt_pending),
      .rtt_recent (rtt_recent),
      .rtt_tx     (tx_entry),
      .rtt_ty     (ty_entry),
      .rtt_addr   (addr_entry),
      .rtt_ticket (ticket_entry),
      .rtt_seq    (seq_entry),
      .rtt_refs   (refs_entry)
  );

endmodule
