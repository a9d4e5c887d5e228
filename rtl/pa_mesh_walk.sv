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
  localparam int unsigned StepCountW = $clog2(STEP_DEPTH + 1);
  localparam int unsigned StartCountW = $clog2(START_DEPTH + 1);

  typedef enum logic [1:0] {
    SLOT_START = 2'd0,
    SLOT_STEP  = 2'd1,
    SLOT_TERM  = 2'd2
  } slot_e;

  // ==========================================================================
  // Slot sequencer
  // ==========================================================================
  logic                    active;
  logic                    term_next;
  logic  [ MESH_IDX_W-1:0] column;
  logic  [ MESH_IDX_W-1:0] cell_row;
  logic  [     CELL_W-1:0] v_pos;
  logic  [    OUT_Y_W-1:0] line;
  logic                    issue;
  slot_e                   issue_kind;
  logic  [ StepCountW-1:0] step_count;
  logic  [StartCountW-1:0] start_count;
  logic  [ StepCountW-1:0] step_inflight;
  logic  [StartCountW-1:0] start_inflight;
  logic                    step_room;
  logic                    start_room;
  logic                    row_ready;
  logic                    push_step;
  logic                    push_start;
  logic                    issue_step;
  logic                    issue_start;

  assign issue_kind  = term_next ? SLOT_TERM : ((column == '0) ? SLOT_START : SLOT_STEP);
  assign issue_step  = issue && (issue_kind != SLOT_START);
  assign issue_start = issue && (issue_kind != SLOT_STEP);
  assign step_room   = (32'(step_count) + 32'(step_inflight)) < STEP_DEPTH;
  assign start_room  = (32'(start_count) + 32'(start_inflight)) < START_DEPTH;
  assign row_ready   = term_next || (cell_row < mesh.rows_ready);
  assign issue       = active && row_ready && step_room && start_room;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      active    <= 1'b0;
      term_next <= 1'b0;
      column    <= '0;
      cell_row  <= '0;
      v_pos     <= '0;
      line      <= '0;
    end else if (start) begin
      active    <= 1'b1;
      term_next <= 1'b0;
      column    <= '0;
      cell_row  <= '0;
      v_pos     <= '0;
      line      <= '0;
    end else if (issue) begin
      if (term_next) begin
        active <= 1'b0;
      end else if (column == MESH_IDX_W'(MESH_CELLS)) begin
        column <= '0;
        line   <= line + 1'b1;
        if (line == lines - 1'b1) begin
          term_next <= 1'b1;
        end
        if (v_pos == cell_h - 1'b1) begin
          v_pos    <= '0;
          cell_row <= cell_row + 1'b1;
        end else begin
          v_pos <= v_pos + 1'b1;
        end
      end else begin
        column <= column + 1'b1;
      end
    end
  end

  assign mesh.coord_rd_en   = issue && !term_next;
  assign mesh.coord_rd_row  = cell_row;
  assign mesh.coord_rd_col  = column;
  assign mesh.coord_release = cell_row;

  // ==========================================================================
  // Slot pipeline control
  // ==========================================================================
  logic slot_valid[1:PushStage];
  slot_e slot_kind[1:PushStage];
  logic [CELL_W-1:0] v_1;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      for (int k = 1; k <= PushStage; k++) begin
        slot_valid[k] <= 1'b0;
      end
    end else begin
      slot_valid[1] <= issue;
      for (int k = 2; k <= PushStage; k++) begin
        slot_valid[k] <= slot_valid[k-1];
      end
    end
  end

  always_ff @(posedge clk) begin
    slot_kind[1] <= issue_kind;
    v_1          <= v_pos;
    for (int k = 2; k <= PushStage; k++) begin
      slot_kind[k] <= slot_kind[k-1];
    end
  end

  assign push_step  = slot_valid[PushStage] && (slot_kind[PushStage] != SLOT_START);
  assign push_start = slot_valid[PushStage] && (slot_kind[PushStage] != SLOT_STEP);

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      step_inflight  <= '0;
      start_inflight <= '0;
      produced       <= '0;
    end else begin
      step_inflight  <= step_inflight + StepCountW'(issue_step) - StepCountW'(push_step);
      start_inflight <= start_inflight + StartCountW'(issue_start) - StartCountW'(push_start);
      produced       <= produced + 19'(push_step);
    end
  end

  // ==========================================================================
  // Vertical interpolation
  // ==========================================================================
  typedef logic signed [23:0] blend_t;
  typedef logic signed [28:0] value_t;

  blend_t [NumAxes-1:0] l_2;
  blend_t [NumAxes-1:0] l_prev;
  value_t [NumAxes-1:0] value_3;

  always_ff @(posedge clk) begin
    for (int a = 0; a < NumAxes; a++) begin
      logic signed [15:0] top;
      logic signed [15:0] bottom;
      top    = mesh.coord_rd_top[a*MESH_OFS_W+:MESH_OFS_W];
      bottom = mesh.coord_rd_bottom[a*MESH_OFS_W+:MESH_OFS_W];
      l_2[a] <= 24'(top * $signed({1'b0, cell_h - v_1})) + 24'(bottom * $signed({1'b0, v_1}));
    end
  end

  always_ff @(posedge clk) begin
    if (slot_valid[2]) begin
      l_prev <= l_2;
    end
    for (int a = 0; a < NumAxes; a++) begin
      case (slot_kind[2])
        SLOT_START: value_3[a] <= 29'(l_2[a] * $signed({1'b0, cell_w}));
        SLOT_STEP:  value_3[a] <= 29'(l_2[a]) - 29'(l_prev[a]);
        default:    value_3[a] <= '0;
      endcase
    end
  end

  // ==========================================================================
  // Split by N and record FIFOs
  // ==========================================================================
  logic [NumAxes-1:0][29:0] record;

  for (genvar a = 0; a < NumAxes; a++) begin : g_split
    logic signed [17:0] quotient;
    logic        [11:0] remainder;

    pa_nsplit #(
        .VALUE_W(29),
        .QUOT_W (18)
    ) u_split (
        .clk      (clk),
        .value    (value_3[a]),
        .n        (n),
        .n_recip  (n_recip),
        .quotient (quotient),
        .remainder(remainder)
    );

    assign record[a] = {quotient, remainder};
  end

  // The slot credit keeps both FIFOs from filling, so in_ready is not used.
  // verilator lint_off PINCONNECTEMPTY
  pa_fifo #(
      .DEPTH(STEP_DEPTH),
      .WIDTH(NumAxes * 30)
  ) u_step_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (clear),
      .in_valid (push_step),
      .in_ready (),
      .in_data  (record),
      .out_valid(step_valid),
      .out_ready(step_pop),
      .out_data (step_data),
      .count    (step_count)
  );

  pa_fifo #(
      .DEPTH(START_DEPTH),
      .WIDTH(NumAxes * 30)
  ) u_start_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (clear),
      .in_valid (push_start),
      .in_ready (),
      .in_data  (record),
      .out_valid(start_valid),
      .out_ready(start_pop),
      .out_data (start_data),
      .count    (start_count)
  );
  // verilator lint_on PINCONNECTEMPTY

endmodule
