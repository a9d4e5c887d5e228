// ============================================================================
// pa_compositor_ctrl.sv : compositor intake, stage control and skid FIFO
// ============================================================================

module pa_compositor_ctrl
  import pa_pkg::*;
#(
    parameter int unsigned SKID_DEPTH   = 16,
    parameter int unsigned SKID_COUNT_W = $clog2(SKID_DEPTH + 1)
) (
    input  logic                                               clk,
    input  logic                                               rst_n,
           pa_frame_if.unit                                    frame,
    // Only the layer and dither fields of cfg are read
    // verilator lint_off UNUSEDSIGNAL
    input  eye_cfg_t                                           cfg,
    // verilator lint_on UNUSEDSIGNAL
           pa_pix_if.dst                                       pix_in,
           pa_layer_if.dst                                     layers,
           pa_out_if.src                                       out,
    output logic                                               cnt_quad_out,
    output logic            [  NUM_LAYERS-1:0]                 blend_use,
    output logic            [    QUAD_PIX-1:0][FRAC_OUT_W-1:0] dither_bias,
    input  rgb_t            [    QUAD_PIX-1:0]                 dither_pix,
    output logic            [  NUM_LAYERS-1:0]                 covered,
    output logic            [  NUM_LAYERS-1:0]                 layer_missing,
    output logic                                               aborted,
    output logic                                               accept,
    output logic            [SKID_COUNT_W-1:0]                 skid_count,
    output logic            [             3:0]                 inflight,
    output logic                                               push
);

  // ==========================================================================
  // Pipeline stages
  // ==========================================================================
  // Stage 0 holds the accepted quad. Layer l blends in stages 2l + 1 (product)
  // and 2l + 2 (sum), the dither stage follows and the last stage writes the
  // skid FIFO.
  localparam int unsigned DitherStage = 2 * NUM_LAYERS + 1;
  localparam int unsigned LastStage = DitherStage;
  localparam int unsigned UseStages = 2 * NUM_LAYERS;

  typedef struct packed {
    logic [FRAME_NUM_W-1:0] frame;
    logic [1:0]             row;
    logic                   sof;
    logic                   eol;
  } tag_t;

  // ==========================================================================
  // Layer coverage of the offered quad
  // ==========================================================================
  logic credit;

  always_comb begin
    for (int l = 0; l < NUM_LAYERS; l++) begin
      logic [OUT_QX_W:0] qx_end;
      logic [ OUT_Y_W:0] y_end;
      qx_end = {1'b0, cfg.layer[l].qx0} + {1'b0, cfg.layer[l].qw};
      y_end = {1'b0, cfg.layer[l].y0} + {1'b0, cfg.layer[l].h};
      covered[l] = cfg.layer[l].en
          && (pix_in.data.qx >= cfg.layer[l].qx0) && ({1'b0, pix_in.data.qx} < qx_end)
          && (pix_in.data.line >= cfg.layer[l].y0) && ({1'b0, pix_in.data.line} < y_end);
      layer_missing[l] = covered[l] && !layers.valid[l];
    end
  end

  // After an abort every offered quad is taken and dropped until the flush,
  // so that no unit upstream waits on the compositor.
  assign credit       = (32'(skid_count) + 32'(inflight)) < SKID_DEPTH;
  assign accept       = pix_in.valid && !aborted && credit && (layer_missing == '0);
  assign pix_in.ready = aborted ? 1'b1 : (credit && (layer_missing == '0));

  always_comb begin
    for (int l = 0; l < NUM_LAYERS; l++) begin
      layers.ready[l] = aborted ? 1'b1 : (accept && covered[l]);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aborted <= 1'b0;
    end else if (frame.flush) begin
      aborted <= 1'b0;
    end else if (frame.abort) begin
      aborted <= 1'b1;
    end
  end

  // ==========================================================================
  // Stage valid and tags
  // ==========================================================================
  logic stage_valid[0:LastStage];
  tag_t stage_tag  [0:LastStage];

  always_ff @(posedge clk) begin
    if (!rst_n || frame.flush || frame.abort || aborted) begin
      for (int s = 0; s <= LastStage; s++) begin
        stage_valid[s] <= 1'b0;
      end
    end else begin
      stage_valid[0] <= accept;
      for (int s = 1; s <= LastStage; s++) begin
        stage_valid[s] <= stage_valid[s-1];
      end
    end
  end

  always_ff @(posedge clk) begin
    stage_tag[0].frame <= pix_in.data.frame;
    stage_tag[0].row   <= pix_in.data.line[1:0];
    stage_tag[0].sof   <= pix_in.data.sof;
    stage_tag[0].eol   <= pix_in.data.eol;
    for (int s = 1; s <= LastStage; s++) begin
      stage_tag[s] <= stage_tag[s-1];
    end
  end

  assign push = stage_valid[LastStage];

  always_ff @(posedge clk) begin
    if (!rst_n || frame.flush || frame.abort || aborted) begin
      inflight <= '0;
    end else begin
      inflight <= inflight + 4'(accept) - 4'(push);
    end
  end

  // ==========================================================================
  // Layer use per blend stage
  // ==========================================================================
  // Stage 0 takes the coverage with the quad. The sum of layer l reads the
  // copy of its product stage.
  // The bits of layers already blended are not read.
  // verilator lint_off UNUSEDSIGNAL
  logic [NUM_LAYERS-1:0] use_stage[0:UseStages-1];
  // verilator lint_on UNUSEDSIGNAL

  always_ff @(posedge clk) begin
    use_stage[0] <= covered;
    for (int s = 1; s < UseStages; s++) begin
      use_stage[s] <= use_stage[s-1];
    end
  end

  always_comb begin
    for (int l = 0; l < NUM_LAYERS; l++) begin
      blend_use[l] = use_stage[2*l+1][l];
    end
  end

  // ==========================================================================
  // Dither thresholds
  // ==========================================================================
  localparam logic [3:0] Bayer[4][4] = '{
      '{4'd0, 4'd8, 4'd2, 4'd10},
      '{4'd12, 4'd4, 4'd14, 4'd6},
      '{4'd3, 4'd11, 4'd1, 4'd9},
      '{4'd15, 4'd7, 4'd13, 4'd5}
  };

  always_comb begin
    for (int k = 0; k < QUAD_PIX; k++) begin
      dither_bias[k] = Bayer[stage_tag[DitherStage-1].row][k];
    end
  end

  // ==========================================================================
  // Dither stage tags
  // ==========================================================================
  logic      [FRAME_NUM_W-1:0] dither_frame;
  logic                        dither_sof;
  logic                        dither_eol;
  out_quad_t                   dither_out;

  always_ff @(posedge clk) begin
    dither_frame <= stage_tag[DitherStage-1].frame;
    dither_sof   <= stage_tag[DitherStage-1].sof;
    dither_eol   <= stage_tag[DitherStage-1].eol;
  end

  always_comb begin
    dither_out.frame = dither_frame;
    dither_out.sof   = dither_sof;
    dither_out.eol   = dither_eol;
    dither_out.pix   = dither_pix;
  end

  // ==========================================================================
  // Skid FIFO
  // ==========================================================================
  logic skid_valid;

  // The pipeline credit keeps the FIFO from filling, so in_ready is not used.
  // verilator lint_off PINCONNECTEMPTY
  pa_fifo #(
      .DEPTH(SKID_DEPTH),
      .WIDTH($bits(out_quad_t))
  ) u_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (frame.flush || frame.abort || aborted),
      .in_valid (push),
      .in_ready (),
      .in_data  (dither_out),
      .out_valid(skid_valid),
      .out_ready(out.ready),
      .out_data (out.data),
      .count    (skid_count)
  );
  // verilator lint_on PINCONNECTEMPTY

  assign out.valid = skid_valid && !aborted && !frame.abort;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cnt_quad_out <= 1'b0;
    end else begin
      cnt_quad_out <= out.valid && out.ready;
    end
  end

endmodule
