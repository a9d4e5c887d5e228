// ============================================================================
// pa_sample_merge.sv : record tags, quad merge and output buffer
// ============================================================================

module pa_sample_merge
  import pa_pkg::*;
  import pa_cache_pkg::*;
#(
    parameter int unsigned OUT_DEPTH    = 8,
    parameter int unsigned FILTER_DEPTH = 3
) (
    input  logic                                             clk,
    input  logic                                             rst_n,
    input  logic                                             discard,
    input  logic                                             issue,
    // verilator lint_off UNUSEDSIGNAL
    input  quad_rec_t                                        head,
    // verilator lint_on UNUSEDSIGNAL
    input  rgb_t                                             border_color,
    input  logic       [           QUAD_PIX-1:0][NUM_CH-1:0] lane_err,
    input  sch_t       [           QUAD_PIX-1:0][NUM_CH-1:0] filtered,
    output logic                                             read_valid,
    output logic       [                    2:0]             in_flight,
    output logic       [$clog2(OUT_DEPTH+1)-1:0]             out_count,
    output logic                                             pix_valid,
    input  logic                                             pix_ready,
    output samp_quad_t                                       pix_data
);

  // Record fields that travel with the data
  typedef struct packed {
    logic [FRAME_NUM_W-1:0] frame;
    logic [OUT_Y_W-1:0]     line;
    logic [OUT_QX_W-1:0]    qx;
    logic                   sof;
    logic                   eol;
    logic [QUAD_PIX-1:0]    oor;
    logic [QUAD_PIX-1:0]    mask;
    logic                   last;
  } tag_info_t;

  // ==========================================================================
  // Read and window stages
  // ==========================================================================
  tag_info_t                read_info;
  logic                     win_valid;
  tag_info_t                win_info;
  logic      [QUAD_PIX-1:0] tap_err;

  always_ff @(posedge clk) begin
    if (!rst_n || discard) begin
      read_valid <= 1'b0;
    end else begin
      read_valid <= issue;
    end
  end

  always_ff @(posedge clk) begin
    if (issue) begin
      read_info <= '{
          frame: head.frame,
          line: head.line,
          qx: head.qx,
          sof: head.sof,
          eol: head.eol,
          oor: head.oor,
          mask: head.mask,
          last: head.last
      };
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || discard) begin
      win_valid <= 1'b0;
    end else begin
      win_valid <= read_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (read_valid) begin
      win_info <= read_info;
    end
  end

  always_comb begin
    for (int p = 0; p < QUAD_PIX; p++) begin
      tap_err[p] = |lane_err[p];
    end
  end

  // ==========================================================================
  // Filter stages
  // ==========================================================================
  logic      [FILTER_DEPTH-1:0]               filt_valid;
  tag_info_t [FILTER_DEPTH-1:0]               filt_info;
  logic      [FILTER_DEPTH-1:0][QUAD_PIX-1:0] filt_err;

  always_ff @(posedge clk) begin
    if (!rst_n || discard) begin
      filt_valid <= '0;
    end else begin
      filt_valid <= {filt_valid[FILTER_DEPTH-2:0], win_valid};
    end
  end

  always_ff @(posedge clk) begin
    filt_info[0] <= win_info;
    filt_err[0]  <= tap_err & ~win_info.oor;
    for (int s = 1; s < FILTER_DEPTH; s++) begin
      filt_info[s] <= filt_info[s-1];
      filt_err[s]  <= filt_err[s-1];
    end
  end

  // ==========================================================================
  // Quad merge
  // ==========================================================================
  tag_info_t                             done_info;
  logic                                  done_valid;
  samp_quad_t                            merged;
  sch_t       [QUAD_PIX-1:0][NUM_CH-1:0] held_pix;
  logic       [QUAD_PIX-1:0]             held_err;

  assign done_valid = filt_valid[FILTER_DEPTH-1];
  assign done_info  = filt_info[FILTER_DEPTH-1];

  always_comb begin
    merged.frame = done_info.frame;
    merged.line  = done_info.line;
    merged.qx    = done_info.qx;
    merged.sof   = done_info.sof;
    merged.eol   = done_info.eol;
    for (int p = 0; p < QUAD_PIX; p++) begin
      if (done_info.oor[p]) begin
        merged.err[p] = 1'b0;
        for (int c = 0; c < NUM_CH; c++) begin
          merged.pix[p][c] = {border_color[c*CH_W+:CH_W], FRAC_OUT_W'(0)};
        end
      end else if (done_info.mask[p]) begin
        merged.err[p] = filt_err[FILTER_DEPTH-1][p];
        merged.pix[p] = filtered[p];
      end else begin
        merged.err[p] = held_err[p];
        merged.pix[p] = held_pix[p];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (done_valid) begin
      held_pix <= merged.pix;
      held_err <= merged.err;
    end
  end

  // ==========================================================================
  // Output buffer
  // ==========================================================================
  logic out_valid;
  logic out_push;
  logic unused_out_room;

  assign out_push = done_valid && done_info.last;

  always_comb begin
    in_flight = 3'(read_valid) + 3'(win_valid);
    for (int s = 0; s < FILTER_DEPTH; s++) begin
      in_flight = in_flight + 3'(filt_valid[s]);
    end
  end

  pa_fifo #(
      .DEPTH(OUT_DEPTH),
      .WIDTH($bits(samp_quad_t))
  ) u_out (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (discard),
      .in_valid (out_push),
      .in_ready (unused_out_room),
      .in_data  (merged),
      .out_valid(out_valid),
      .out_ready(pix_ready),
      .out_data (pix_data),
      .count    (out_count)
  );

  assign pix_valid = rst_n && out_valid && !discard;

endmodule
