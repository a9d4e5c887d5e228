// ============================================================================
// pa_coord_gen.sv : per-pixel source coordinates of one eye
// ============================================================================

module pa_coord_gen
  import pa_pkg::*;
(
    input logic                   clk,
    input logic                   rst_n,
          pa_frame_if.coord       frame,
    input eye_cfg_t               cfg,
    input disp_cfg_t              disp,
    input pose_t            [1:0] pose,
          pa_mesh_if.coord        mesh,
          pa_quad_if.src          quad_out
);

  // ==========================================================================
  // Pipeline stages
  // ==========================================================================
  localparam int unsigned StageW = 4;
  localparam int unsigned StageNx = 6;
  localparam int unsigned RecipLat = 7;
  localparam int unsigned StageDiv = StageW + RecipLat;
  localparam int unsigned DivLat = 16;
  localparam int unsigned StageQ = StageDiv + DivLat;
  localparam int unsigned SplitLat = 6;
  localparam int unsigned StageSplit = StageQ + SplitLat;
  localparam int unsigned LaneLat = 4;
  localparam int unsigned StageLane = StageSplit - LaneLat;
  localparam int unsigned StageSum = StageSplit + 1;
  localparam int unsigned StageOut = StageSplit + 2;
  localparam int unsigned OutDepth = 48;
  localparam int unsigned OutCountW = $clog2(OutDepth + 1);
  localparam int unsigned InflightW = 7;
  localparam int unsigned ProducedW = 19;
  localparam int unsigned NRecipW = DIV_QUOT_W - 1;
  localparam int unsigned NumAxes = 2;

  typedef logic signed [DEN_W-1:0] w_t;
  typedef logic signed [NUM_W-1:0] nx_t;
  typedef logic signed [DIV_QUOT_W-1:0] quot_t;
  typedef logic signed [HOM_Q_W-1:0] hom_q_t;
  typedef logic signed [MESH_Q_W-1:0] mesh_q_t;

  logic aborting;
  logic clear;

  assign aborting = frame.abort;
  assign clear    = frame.flush || aborting;

  // ==========================================================================
  // Issue and control pipeline
  // ==========================================================================
  logic                                       mesh_on;
  logic                                       walk_start;
  logic        [     AREA_W-1:0]              n_area;
  logic        [    NRecipW-1:0]              n_recip;
  logic        [  ProducedW-1:0]              produced;
  logic        [  OutCountW-1:0]              out_count;
  logic                                       push;
  logic                                       recip_w;
  logic                                       recip_nx;
  logic                                       lane_valid;
  logic                                       lane_prologue;
  logic                                       lane_last;
  logic        [FRAME_NUM_W-1:0]              sum_frame;
  logic        [    OUT_Y_W-1:0]              sum_line;
  logic        [   OUT_QX_W-1:0]              sum_qx;
  logic                                       sum_sof;
  logic                                       sum_eol;
  homography_t                                hom_0;
  logic        [    OUT_X_W-1:0]              x0_0;
  logic        [    OUT_Y_W-1:0]              y_0;
  quot_t       [   QUAD_PIX-1:0][NumAxes-1:0] quotient;
  // The in-flight count is read only by the bound checker.
  // verilator lint_off UNUSEDSIGNAL
  logic        [  InflightW-1:0]              inflight;
  // verilator lint_on UNUSEDSIGNAL

  pa_coord_ctl #(
      .STAGE_W   (StageW),
      .STAGE_NX  (StageNx),
      .STAGE_Q   (StageQ),
      .STAGE_LANE(StageLane),
      .STAGE_SUM (StageSum),
      .STAGE_OUT (StageOut),
      .OUT_DEPTH (OutDepth)
  ) u_ctl (
      .clk           (clk),
      .rst_n         (rst_n),
      .flush         (frame.flush),
      .run           (frame.run),
      .abort         (aborting),
      .frame_num     (frame.frame),
      .slices_latched(frame.slices_latched),
      .coord_slice   (frame.coord_slice),
      .cfg           (cfg),
      .disp          (disp),
      .pose          (pose),
      .produced      (produced),
      .out_count     (out_count),
      .lane0_quotient(quotient[0][0][NRecipW-1:0]),
      .n_area        (n_area),
      .n_recip       (n_recip),
      .mesh_on       (mesh_on),
      .walk_start    (walk_start),
      .hom           (hom_0),
      .x0            (x0_0),
      .y             (y_0),
      .recip_w       (recip_w),
      .recip_nx      (recip_nx),
      .lane_valid    (lane_valid),
      .lane_prologue (lane_prologue),
      .lane_last     (lane_last),
      .sum_frame     (sum_frame),
      .sum_line      (sum_line),
      .sum_qx        (sum_qx),
      .sum_sof       (sum_sof),
      .sum_eol       (sum_eol),
      .push          (push),
      .inflight      (inflight)
  );

  // ==========================================================================
  // Homography
  // ==========================================================================
  w_t  [QUAD_PIX-1:0] w_4;
  nx_t [QUAD_PIX-1:0] nx_6;
  nx_t [QUAD_PIX-1:0] ny_6;

  pa_hom_eval u_hom (
      .clk(clk),
      .hom(hom_0),
      .x0 (x0_0),
      .y  (y_0),
      .n  (n_area),
      .w  (w_4),
      .nx (nx_6),
      .ny (ny_6)
  );

  // ==========================================================================
  // Operand delays
  // ==========================================================================
  logic [QUAD_PIX-1:0][DIV_DEN_W-1:0] w_recip;
  logic [QUAD_PIX-1:0][DIV_DEN_W-1:0] w_div;
  nx_t  [QUAD_PIX-1:0]                nx_div;
  nx_t  [QUAD_PIX-1:0]                ny_div;
  logic [QUAD_PIX-1:0][  NumAxes-1:0] coarse;
  logic [QUAD_PIX-1:0]                low_w_split;
  logic [QUAD_PIX-1:0][  NumAxes-1:0] coarse_split;

  pa_coord_delay #(
      .W_DELAY     (RecipLat),
      .NX_DELAY    (StageDiv - StageNx),
      .LOW_W_DELAY (StageSplit - StageW),
      .COARSE_DELAY(StageSplit - StageQ)
  ) u_delay (
      .clk         (clk),
      .recip_w     (recip_w),
      .recip_nx    (recip_nx),
      .n           (n_area),
      .w_4         (w_4),
      .nx_6        (nx_6),
      .ny_6        (ny_6),
      .w_recip     (w_recip),
      .w_div       (w_div),
      .nx_div      (nx_div),
      .ny_div      (ny_div),
      .coarse      (coarse),
      .low_w_split (low_w_split),
      .coarse_split(coarse_split)
  );

  // ==========================================================================
  // Reciprocal and exact division
  // ==========================================================================
  logic [QUAD_PIX-1:0][RECIP_EXP_W-1:0] exponent;
  logic [QUAD_PIX-1:0][    RECIP_W-1:0] recip;

  for (genvar k = 0; k < QUAD_PIX; k++) begin : g_lane
    pa_recip u_recip (
        .clk     (clk),
        .w       (w_recip[k]),
        .exponent(exponent[k]),
        .recip   (recip[k])
    );

    pa_persp_div u_div_x (
        .clk     (clk),
        .nx      (nx_div[k]),
        .w       (w_div[k]),
        .exponent(exponent[k]),
        .recip   (recip[k]),
        .n       (n_area),
        .quotient(quotient[k][0]),
        .coarse  (coarse[k][0])
    );

    pa_persp_div u_div_y (
        .clk     (clk),
        .nx      (ny_div[k]),
        .w       (w_div[k]),
        .exponent(exponent[k]),
        .recip   (recip[k]),
        .n       (n_area),
        .quotient(quotient[k][1]),
        .coarse  (coarse[k][1])
    );
  end

  // ==========================================================================
  // Split by N
  // ==========================================================================
  hom_q_t [QUAD_PIX-1:0][NumAxes-1:0]                 hom_q;
  logic   [QUAD_PIX-1:0][NumAxes-1:0][AREA_REM_W-1:0] hom_r;

  for (genvar k = 0; k < QUAD_PIX; k++) begin : g_split
    for (genvar axis = 0; axis < NumAxes; axis++) begin : g_axis
      pa_nsplit #(
          .VALUE_W(DIV_QUOT_W),
          .QUOT_W (HOM_Q_W)
      ) u_split (
          .clk      (clk),
          .value    (quotient[k][axis]),
          .n        (n_area),
          .n_recip  (n_recip),
          .quotient (hom_q[k][axis]),
          .remainder(hom_r[k][axis])
      );
    end
  end

  // ==========================================================================
  // Mesh walk
  // ==========================================================================
  // The record valid flags are read only by the bound checker.
  // verilator lint_off UNUSEDSIGNAL
  logic                                                    step_valid;
  logic    [MESH_AXES-1:0][MESH_REC_W-1:0]                 step_data;
  logic                                                    step_pop;
  logic                                                    start_valid;
  // verilator lint_on UNUSEDSIGNAL
  logic    [MESH_AXES-1:0][MESH_REC_W-1:0]                 start_data;
  logic                                                    start_pop;
  mesh_q_t [ QUAD_PIX-1:0][ MESH_AXES-1:0]                 mesh_q;
  logic    [ QUAD_PIX-1:0][ MESH_AXES-1:0][AREA_REM_W-1:0] mesh_r;

  pa_mesh_walk u_walk (
      .clk        (clk),
      .rst_n      (rst_n),
      .clear      (clear),
      .start      (walk_start),
      .cell_w     (cfg.cell_w),
      .cell_h     (cfg.cell_h),
      .lines      (disp.vact),
      .n          (n_area),
      .n_recip    (n_recip),
      .mesh       (mesh),
      .step_valid (step_valid),
      .step_data  (step_data),
      .step_pop   (step_pop),
      .start_valid(start_valid),
      .start_data (start_data),
      .start_pop  (start_pop),
      .produced   (produced)
  );

  pa_mesh_lane u_lane (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (clear),
      .mesh_en   (mesh_on),
      .cell_w    (cfg.cell_w),
      .n         (n_area),
      .valid     (lane_valid),
      .prologue  (lane_prologue),
      .last      (lane_last),
      .step_data (step_data),
      .step_pop  (step_pop),
      .start_data(start_data),
      .start_pop (start_pop),
      .mesh_q    (mesh_q),
      .mesh_r    (mesh_r)
  );

  // ==========================================================================
  // Sum and range check
  // ==========================================================================
  coord_t [QUAD_PIX-1:0][NUM_CH-1:0] coord;
  logic   [QUAD_PIX-1:0]             oor;

  for (genvar k = 0; k < QUAD_PIX; k++) begin : g_sum
    pa_coord_sum u_sum (
        .clk    (clk),
        .n      (n_area),
        .hom_q  (hom_q[k]),
        .hom_r  (hom_r[k]),
        .mesh_q (mesh_q[k]),
        .mesh_r (mesh_r[k]),
        .low_w  (low_w_split[k]),
        .coarse (coarse_split[k]),
        .coord  (coord[k]),
        .outside(oor[k])
    );
  end

  // ==========================================================================
  // Output FIFO and frame done
  // ==========================================================================
  logic done;

  pa_coord_out #(
      .OUT_DEPTH(OutDepth)
  ) u_out (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (frame.flush),
      .abort    (aborting),
      .lines    (disp.vact),
      .push     (push),
      .sum_frame(sum_frame),
      .sum_line (sum_line),
      .sum_qx   (sum_qx),
      .sum_sof  (sum_sof),
      .sum_eol  (sum_eol),
      .coord    (coord),
      .oor      (oor),
      .out_valid(quad_out.valid),
      .out_ready(quad_out.ready),
      .out_data (quad_out.data),
      .count    (out_count),
      .done     (done)
  );

  assign frame.coord_done = done;

endmodule
