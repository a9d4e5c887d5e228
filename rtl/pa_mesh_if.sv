// ============================================================================
// pa_mesh_if.sv : mesh row buffer read ports
// ============================================================================

// A read returns the vertices at (col, row) and (col, row + 1) one clock
// after rd_en. Cell rows below rows_ready are resident. A reader releases
// cell rows below its release count once it no longer needs them.
interface pa_mesh_if;
  import pa_pkg::*;

  // Coordinate generator port
  logic                  coord_rd_en;
  logic [MESH_IDX_W-1:0] coord_rd_row;
  logic [MESH_IDX_W-1:0] coord_rd_col;
  mesh_vert_t            coord_rd_top;
  mesh_vert_t            coord_rd_bottom;
  logic [MESH_IDX_W-1:0] coord_release;

  // Scan-ahead port
  logic                  scan_rd_en;
  logic [MESH_IDX_W-1:0] scan_rd_row;
  logic [MESH_IDX_W-1:0] scan_rd_col;
  mesh_vert_t            scan_rd_top;
  mesh_vert_t            scan_rd_bottom;

  // Residency
  logic [MESH_IDX_W-1:0] rows_ready;

  modport buffer(
      input  coord_rd_en,
      input  coord_rd_row,
      input  coord_rd_col,
      output coord_rd_top,
      output coord_rd_bottom,
      input  coord_release,
      input  scan_rd_en,
      input  scan_rd_row,
      input  scan_rd_col,
      output scan_rd_top,
      output scan_rd_bottom,
      output rows_ready
  );

  modport coord(
      output coord_rd_en,
      output coord_rd_row,
      output coord_rd_col,
      input  coord_rd_top,
      input  coord_rd_bottom,
      output coord_release,
      input  rows_ready
  );

  modport scan(
      output scan_rd_en,
      output scan_rd_row,
      output scan_rd_col,
      input  scan_rd_top,
      input  scan_rd_bottom,
      input  rows_ready
  );
endinterface
