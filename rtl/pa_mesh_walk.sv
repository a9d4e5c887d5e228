// ============================================================================
// pa_mesh_walk.sv : per-line mesh steps split by the cell area
// ============================================================================

module pa_mesh_walk
  import pa_pkg::*;
#(
    parameter int unsigned STEP_DEPTH  = 32,
    parameter int unsigned START_DEPTH = 4
) (
    input  logic                                clk,
    input  logic                                rst_n,
    input  logic                                clear,
    input  logic                                start,
    input  logic            [ CELL_W-1:0]       cell_w,
    input  logic            [ CELL_W-1:0]       cell_h,
    input  logic            [OUT_Y_W-1:0]       lines,
    input  logic            [       12:0]       n,
    input  logic            [       30:0]       n_recip,
           pa_mesh_if.coord                     mesh,
    output logic                                step_valid,
    output logic            [        5:0][29:0] step_data,
    input  logic                                step_pop,
    output logic                                start_valid,
    output logic            [        5:0][29:0] start_data,
    input  logic                                start_pop,
    output logic            [       18:0]       produced
);

  // Each line yields one start record (cw L(0) split by N) and 64 step
  // records (L(J+1) - L(J) split by N), where L(J) = (ch - v) o(J, I) +
  // v o(J, I + 1) for each of the six channel axes. One zero start record
  // and one zero step record follow the last line, so the walker can always
  // look one record ahead.
  localparam int unsigned NumAxes = 2 * NUM_CH;
  localparam int unsigned SplitLatency = 6;
  localparam int unsigned PushStage = 3 + SplitLatency;

  // ==========================================================================
  // Row and cell stepping
  // ==========================================================================
  logic              step_room;
  logic              start_room;
  logic              issue_step;
  logic              issue_start;
  logic              push_step;
  logic              push_start;
  logic              blend_valid;
  logic              blend_start;
  logic              blend_step;
  logic [CELL_W-1:0] weight_top;
  logic [CELL_W-1:0] weight_bottom;

  pa_mesh_walk_seq #(
      .PUSH_STAGE(PushStage)
  ) u_seq (
      .clk          (clk),
      .rst_n        (rst_n),
      .clear        (clear),
      .start        (start),
      .cell_h       (cell_h),
      .lines        (lines),
      .step_room    (step_room),
      .start_room   (start_room),
      .rows_ready   (mesh.rows_ready),
      .rd_en        (mesh.coord_rd_en),
      .rd_row       (mesh.coord_rd_row),
      .rd_col       (mesh.coord_rd_col),
      .release_row  (mesh.coord_release),
      .issue_step   (issue_step),
      .issue_start  (issue_start),
      .blend_valid  (blend_valid),
      .blend_start  (blend_start),
      .blend_step   (blend_step),
      .weight_top   (weight_top),
      .weight_bottom(weight_bottom),
      .push_step    (push_step),
      .push_start   (push_start)
  );

  // ==========================================================================
  // Vertical interpolation and split by N
  // ==========================================================================
  logic [NumAxes-1:0][29:0] record;

  for (genvar a = 0; a < NumAxes; a++) begin : g_split
    logic signed [28:0] value_3;
    logic signed [17:0] quotient;
    logic        [11:0] remainder;

    pa_mesh_blend u_blend (
        .clk          (clk),
        .cell_w       (cell_w),
        .weight_top   (weight_top),
        .weight_bottom(weight_bottom),
        .top          (mesh.coord_rd_top[a*MESH_OFS_W+:MESH_OFS_W]),
        .bottom       (mesh.coord_rd_bottom[a*MESH_OFS_W+:MESH_OFS_W]),
        .valid        (blend_valid),
        .start        (blend_start),
        .step         (blend_step),
        .value        (value_3)
    );

    pa_nsplit #(
        .VALUE_W(29),
        .QUOT_W (18)
    ) u_split (
        .clk      (clk),
        .value    (value_3),
        .n        (n),
        .n_recip  (n_recip),
        .quotient (quotient),
        .remainder(remainder)
    );

    assign record[a] = {quotient, remainder};
  end

  // ==========================================================================
  // Record FIFOs
  // ==========================================================================
  pa_mesh_records #(
      .STEP_DEPTH (STEP_DEPTH),
      .START_DEPTH(START_DEPTH)
  ) u_records (
      .clk        (clk),
      .rst_n      (rst_n),
      .clear      (clear),
      .issue_step (issue_step),
      .issue_start(issue_start),
      .push_step  (push_step),
      .push_start (push_start),
      .record     (record),
      .step_room  (step_room),
      .start_room (start_room),
      .step_valid (step_valid),
      .step_data  (step_data),
      .step_pop   (step_pop),
      .start_valid(start_valid),
      .start_data (start_data),
      .start_pop  (start_pop),
      .produced   (produced)
  );

endmodule
