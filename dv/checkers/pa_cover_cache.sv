// ============================================================================
// pa_cover_cache.sv : cover points of the tile cache and sampler
// ============================================================================

module pa_cover_cache
  import pa_pkg::*;
  import pa_cache_pkg::*;
(
    input logic                                 clk,
    input logic                                 rst_n,

    // Quads in and records out of the lookup
    input logic                                 quad_take,
    input quad_coord_t                          quad,
    input logic                                 border_mode,
    input logic              [ SRC_DIM_W-1:0]   src_w,
    input logic              [ SRC_DIM_W-1:0]   src_h,
    input logic                                 rec_take,
    input quad_rec_t                            rec,

    // FIFOs
    input logic                                 wait_full,
    input logic                                 wait_drain,
    input logic              [CACHE_HALVES-1:0] part_full,
    input logic              [CACHE_HALVES-1:0] part_drain,
    input logic              [CACHE_HALVES-1:0] result_full,
    input logic              [CACHE_HALVES-1:0] result_drain,
    input logic              [CACHE_HALVES-1:0] fill_full,
    input logic              [CACHE_HALVES-1:0] fill_drain,
    input logic                                 queue_full,
    input logic                                 queue_drain,
    input logic                                 sampler_full,
    input logic                                 sampler_drain
);

  // ==========================================================================
  // Footprints at the image edge
  // ==========================================================================
  // The bilinear footprint of a pixel spans texels floor(u) and floor(u) + 1
  // in each axis.
  logic edge_seen;

  always_comb begin
    edge_seen = 1'b0;
    for (int p = 0; p < QUAD_PIX; p++) begin
      for (int c = 0; c < NUM_CH; c++) begin
        logic signed [COORD_W-SUBPIX_W-1:0] col;
        logic signed [COORD_W-SUBPIX_W-1:0] row;
        col = quad.coord[p][c].u[COORD_W-1:SUBPIX_W];
        row = quad.coord[p][c].v[COORD_W-1:SUBPIX_W];
        if (!quad.oor[p] && (col < 0 || row < 0 || 32'(col) + 1 >= 32'(src_w)
            || 32'(row) + 1 >= 32'(src_h))) begin
          edge_seen = 1'b1;
        end
      end
    end
  end

  c_border_clamp :
  cover property (@(posedge clk) disable iff (!rst_n)
      quad_take && edge_seen && border_mode == BORDER_CLAMP);

  c_border_color :
  cover property (@(posedge clk) disable iff (!rst_n)
      quad_take && edge_seen && border_mode == BORDER_COLOR);

  // ==========================================================================
  // Quad over four tiles in every channel
  // ==========================================================================
  logic straddle;

  always_comb begin
    straddle = rec.mask == '1;
    for (int c = 0; c < NUM_CH; c++) begin
      if (rec.win[c].need != '1) begin
        straddle = 1'b0;
      end
    end
  end

  c_quad_four_tiles_each :
  cover property (@(posedge clk) disable iff (!rst_n) rec_take && straddle);

  // ==========================================================================
  // FIFO full and drained
  // ==========================================================================
  c_lookup_wait_fifo_full :
  cover property (@(posedge clk) disable iff (!rst_n) wait_full);

  c_lookup_wait_fifo_empty :
  cover property (@(posedge clk) disable iff (!rst_n) wait_drain);

  c_lookup_part_fifo_full :
  cover property (@(posedge clk) disable iff (!rst_n) part_full != '0);

  c_lookup_part_fifo_empty :
  cover property (@(posedge clk) disable iff (!rst_n) part_drain != '0);

  c_lookup_result_fifo_full :
  cover property (@(posedge clk) disable iff (!rst_n) result_full != '0);

  c_lookup_result_fifo_empty :
  cover property (@(posedge clk) disable iff (!rst_n) result_drain != '0);

  c_dir_fill_fifo_full :
  cover property (@(posedge clk) disable iff (!rst_n) fill_full != '0);

  c_dir_fill_fifo_empty :
  cover property (@(posedge clk) disable iff (!rst_n) fill_drain != '0);

  c_sample_queue_full :
  cover property (@(posedge clk) disable iff (!rst_n) queue_full);

  c_sample_queue_empty :
  cover property (@(posedge clk) disable iff (!rst_n) queue_drain);

  c_sampler_fifo_full :
  cover property (@(posedge clk) disable iff (!rst_n) sampler_full);

  c_sampler_fifo_empty :
  cover property (@(posedge clk) disable iff (!rst_n) sampler_drain);

endmodule
