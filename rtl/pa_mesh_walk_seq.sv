// ============================================================================
// pa_mesh_walk_seq.sv : row and cell stepping of the mesh walk
// ============================================================================

module pa_mesh_walk_seq
  import pa_pkg::*;
#(
    parameter int unsigned PUSH_STAGE = 9
) (
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic                  clear,
    input  logic                  start,
    input  logic [    CELL_W-1:0] cell_h,
    input  logic [   OUT_Y_W-1:0] lines,
    input  logic                  step_room,
    input  logic                  start_room,
    input  logic [MESH_IDX_W-1:0] rows_ready,
    output logic                  rd_en,
    output logic [MESH_IDX_W-1:0] rd_row,
    output logic [MESH_IDX_W-1:0] rd_col,
    output logic [MESH_IDX_W-1:0] release_row,
    output logic                  issue_step,
    output logic                  issue_start,
    output logic                  blend_valid,
    output logic                  blend_start,
    output logic                  blend_step,
    output logic [    CELL_W-1:0] weight_top,
    output logic [    CELL_W-1:0] weight_bottom,
    output logic                  push_step,
    output logic                  push_start
);

  typedef enum logic [1:0] {
    SLOT_START = 2'd0,
    SLOT_STEP  = 2'd1,
    SLOT_TERM  = 2'd2
  } slot_e;

  // ==========================================================================
  // Slot sequencer
  // ==========================================================================
  logic                   active;
  logic                   term_next;
  logic  [MESH_IDX_W-1:0] column;
  logic  [MESH_IDX_W-1:0] cell_row;
  logic  [    CELL_W-1:0] v_pos;
  logic  [   OUT_Y_W-1:0] line;
  logic                   issue;
  slot_e                  issue_kind;
  logic                   row_ready;

  assign issue_kind  = term_next ? SLOT_TERM : ((column == '0) ? SLOT_START : SLOT_STEP);
  assign issue_step  = issue && (issue_kind != SLOT_START);
  assign issue_start = issue && (issue_kind != SLOT_STEP);
  assign row_ready   = term_next || (cell_row < rows_ready);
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

  assign rd_en       = issue && !term_next;
  assign rd_row      = cell_row;
  assign rd_col      = column;
  assign release_row = cell_row;

  // ==========================================================================
  // Slot pipeline control
  // ==========================================================================
  logic              slot_valid[1:PUSH_STAGE];
  slot_e             slot_kind [1:PUSH_STAGE];
  logic [CELL_W-1:0] v_1;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      for (int k = 1; k <= PUSH_STAGE; k++) begin
        slot_valid[k] <= 1'b0;
      end
    end else begin
      slot_valid[1] <= issue;
      for (int k = 2; k <= PUSH_STAGE; k++) begin
        slot_valid[k] <= slot_valid[k-1];
      end
    end
  end

  always_ff @(posedge clk) begin
    slot_kind[1] <= issue_kind;
    v_1          <= v_pos;
    for (int k = 2; k <= PUSH_STAGE; k++) begin
      slot_kind[k] <= slot_kind[k-1];
    end
  end

  assign weight_top    = cell_h - v_1;
  assign weight_bottom = v_1;
  assign blend_valid   = slot_valid[2];
  assign blend_start   = slot_kind[2] == SLOT_START;
  assign blend_step    = slot_kind[2] == SLOT_STEP;
  assign push_step     = slot_valid[PUSH_STAGE] && (slot_kind[PUSH_STAGE] != SLOT_START);
  assign push_start    = slot_valid[PUSH_STAGE] && (slot_kind[PUSH_STAGE] != SLOT_STEP);

endmodule
