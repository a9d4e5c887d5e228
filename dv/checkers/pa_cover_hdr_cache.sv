// ============================================================================
// pa_cover_hdr_cache.sv : cover points of the header cache
// ============================================================================

module pa_cover_hdr_cache
  import pa_pkg::*;
(
    input logic                         clk,
    input logic                         rst_n,
    input logic                         fill_valid,
    input logic                         fill_err,
    input logic [FILL_RING_ENTRIES-1:0] fill_waiters,
    input logic                         lk_full,
    input logic                         lk_drain,
    input logic                         pf_full,
    input logic                         pf_drain,
    input logic                         hreq_full,
    input logic                         hreq_drain,
    input logic                         tile_full,
    input logic                         tile_drain
);

  // ==========================================================================
  // Failed sector with fills waiting
  // ==========================================================================
  c_hdr_err_fill_waiting :
  cover property (@(posedge clk) disable iff (!rst_n)
      fill_valid && fill_err && fill_waiters != '0);

  c_hdr_err_fills_merged :
  cover property (@(posedge clk) disable iff (!rst_n)
      fill_valid && fill_err && $countones(fill_waiters) >= 2);

  // ==========================================================================
  // FIFO full and drained
  // ==========================================================================
  c_hdr_lookup_fifo_full :
  cover property (@(posedge clk) disable iff (!rst_n) lk_full);

  c_hdr_lookup_fifo_empty :
  cover property (@(posedge clk) disable iff (!rst_n) lk_drain);

  c_hdr_prefetch_fifo_full :
  cover property (@(posedge clk) disable iff (!rst_n) pf_full);

  c_hdr_prefetch_fifo_empty :
  cover property (@(posedge clk) disable iff (!rst_n) pf_drain);

  c_hdr_read_fifo_full :
  cover property (@(posedge clk) disable iff (!rst_n) hreq_full);

  c_hdr_read_fifo_empty :
  cover property (@(posedge clk) disable iff (!rst_n) hreq_drain);

  c_hdr_tile_fifo_full :
  cover property (@(posedge clk) disable iff (!rst_n) tile_full);

  c_hdr_tile_fifo_empty :
  cover property (@(posedge clk) disable iff (!rst_n) tile_drain);

endmodule
