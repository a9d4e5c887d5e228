// ============================================================================
// pa_sample_merge_flat.sv : flat-port wrapper of the sampler quad merge
// ============================================================================

module pa_sample_merge_flat
  import pa_pkg::*;
  import pa_cache_pkg::*;
#(
    parameter int unsigned OUT_DEPTH    = 8,
    parameter int unsigned FILTER_DEPTH = 3
) (
    input logic clk_core,
    input logic rst_core_n,
    input logic discard,

    // ========================================================================
    // Issued record and filter lanes
    // ========================================================================
    input logic                                 issue,
    input quad_rec_t                            head,
    input rgb_t                                 border_color,
    input logic      [QUAD_PIX-1:0][NUM_CH-1:0] lane_err,
    input sch_t      [QUAD_PIX-1:0][NUM_CH-1:0] filtered,

    // ========================================================================
    // Credits and sampled quads
    // ========================================================================
    output logic                                 read_valid,
    output logic       [                    2:0] in_flight,
    output logic       [$clog2(OUT_DEPTH+1)-1:0] out_count,
    output logic                                 samp_valid,
    input  logic                                 samp_ready,
    output samp_quad_t                           samp_data
);

  // ==========================================================================
  // Quad merge
  // ==========================================================================
  pa_sample_merge #(
      .OUT_DEPTH   (OUT_DEPTH),
      .FILTER_DEPTH(FILTER_DEPTH)
  ) u_merge (
      .clk         (clk_core),
      .rst_n       (rst_core_n),
      .discard     (discard),
      .issue       (issue),
      .head        (head),
      .border_color(border_color),
      .lane_err    (lane_err),
      .filtered    (filtered),
      .read_valid  (read_valid),
      .in_flight   (in_flight),
      .out_count   (out_count),
      .pix_valid   (samp_valid),
      .pix_ready   (samp_ready),
      .pix_data    (samp_data)
  );

endmodule
