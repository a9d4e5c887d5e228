// ============================================================================
// pa_scan_box_mesh.sv : mesh offset bounds of a probe
// ============================================================================

module pa_scan_box_mesh
  import pa_pkg::*;
(
    input  logic                             clk,
    input  logic                             rst_n,
    input  logic                             clear,
    input  logic                             mesh_on,
    input  logic                             in_valid,
    input  logic                             in_read,
    input  logic                             in_run_start,
    input  mesh_vert_t                       mesh_top,
    input  mesh_vert_t                       mesh_bottom,
    input  logic                             span2_3,
    output logic       [1:0][MESH_OFS_W-1:0] out_lo,
    output logic       [1:0][MESH_OFS_W-1:0] out_hi
);

  localparam int unsigned StageEnd = 5;
  localparam int unsigned RecipLat = 7;
  localparam int unsigned StageSpan = StageEnd + RecipLat + 3;
  localparam int unsigned StageBound = 4;
  localparam int unsigned NumAxes = 2;
  localparam int unsigned HistCols = 3;

  localparam logic signed [MESH_OFS_W-1:0] OfsMax = {1'b0, {(MESH_OFS_W - 1) {1'b1}}};
  localparam logic signed [MESH_OFS_W-1:0] OfsMin = {1'b1, {(MESH_OFS_W - 1) {1'b0}}};

  typedef logic signed [MESH_OFS_W-1:0] ofs_t;

  // Per vertex column: smallest and largest offset of each axis
  typedef struct packed {
    logic valid;
    ofs_t x_lo;
    ofs_t x_hi;
    ofs_t y_lo;
    ofs_t y_hi;
  } col_t;

  // ==========================================================================
  // Mesh columns
  // ==========================================================================
  logic read_1;
  logic run_start_1;
  col_t column_2;
  logic read_2;
  logic run_start_2;
  col_t history[HistCols];

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      read_1 <= 1'b0;
      read_2 <= 1'b0;
    end else begin
      read_1 <= in_valid && in_read;
      read_2 <= read_1;
    end
  end

  always_ff @(posedge clk) begin
    run_start_1 <= in_run_start;
    run_start_2 <= run_start_1;
  end

  // Bounds of each vertex row over the three channels, as a tree of
  // two compares, and of the column over both rows as the history is written
  function automatic ofs_t ofs_min(ofs_t first, ofs_t second);
    return (second < first) ? second : first;
  endfunction

  function automatic ofs_t ofs_max(ofs_t first, ofs_t second);
    return (second > first) ? second : first;
  endfunction

  ofs_t x_lo_2[2];
  ofs_t x_hi_2[2];
  ofs_t y_lo_2[2];
  ofs_t y_hi_2[2];

  always_ff @(posedge clk) begin
    for (int r = 0; r < 2; r++) begin
      mesh_vert_t vert;
      vert = (r == 0) ? mesh_top : mesh_bottom;
      x_lo_2[r] <= ofs_min(ofs_min(vert.r_dx, vert.g_dx), vert.b_dx);
      x_hi_2[r] <= ofs_max(ofs_max(vert.r_dx, vert.g_dx), vert.b_dx);
      y_lo_2[r] <= ofs_min(ofs_min(vert.r_dy, vert.g_dy), vert.b_dy);
      y_hi_2[r] <= ofs_max(ofs_max(vert.r_dy, vert.g_dy), vert.b_dy);
    end
  end

  assign column_2 = '{
          valid: 1'b1,
          x_lo: ofs_min(x_lo_2[0], x_lo_2[1]),
          x_hi: ofs_max(x_hi_2[0], x_hi_2[1]),
          y_lo: ofs_min(y_lo_2[0], y_lo_2[1]),
          y_hi: ofs_max(y_hi_2[0], y_hi_2[1])
      };

  // The newest column read is in entry 0. A run starts at a new line or
  // after the walk moved, and forgets the columns before it.
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      for (int h = 0; h < HistCols; h++) begin
        history[h].valid <= 1'b0;
      end
    end else if (read_2) begin
      history[0] <= column_2;
      for (int h = 1; h < HistCols; h++) begin
        history[h] <= history[h-1];
        if (run_start_2) begin
          history[h].valid <= 1'b0;
        end
      end
    end
  end

  // ==========================================================================
  // Bounds of the probe
  // ==========================================================================
  // The last two columns count, and the one before them when the probe
  // reaches into a second cell.
  ofs_t mesh_lo_3[NumAxes];
  ofs_t mesh_hi_3[NumAxes];
  ofs_t mesh_lo_d[StageBound:StageSpan][NumAxes];
  ofs_t mesh_hi_d[StageBound:StageSpan][NumAxes];

  always_comb begin
    for (int a = 0; a < NumAxes; a++) begin
      mesh_lo_3[a] = '0;
      mesh_hi_3[a] = '0;
    end
    if (mesh_on) begin
      for (int a = 0; a < NumAxes; a++) begin
        mesh_lo_3[a] = OfsMax;
        mesh_hi_3[a] = OfsMin;
      end
      for (int h = 0; h < HistCols; h++) begin
        if (history[h].valid && (h < 2 || span2_3)) begin
          if (history[h].x_lo < mesh_lo_3[0]) mesh_lo_3[0] = history[h].x_lo;
          if (history[h].x_hi > mesh_hi_3[0]) mesh_hi_3[0] = history[h].x_hi;
          if (history[h].y_lo < mesh_lo_3[1]) mesh_lo_3[1] = history[h].y_lo;
          if (history[h].y_hi > mesh_hi_3[1]) mesh_hi_3[1] = history[h].y_hi;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    mesh_lo_d[StageBound] <= mesh_lo_3;
    mesh_hi_d[StageBound] <= mesh_hi_3;
    for (int s = StageBound + 1; s <= StageSpan; s++) begin
      mesh_lo_d[s] <= mesh_lo_d[s-1];
      mesh_hi_d[s] <= mesh_hi_d[s-1];
    end
  end

  always_comb begin
    for (int a = 0; a < NumAxes; a++) begin
      out_lo[a] = mesh_lo_d[StageSpan][a];
      out_hi[a] = mesh_hi_d[StageSpan][a];
    end
  end

endmodule
