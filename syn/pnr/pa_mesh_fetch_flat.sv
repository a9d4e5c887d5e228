// ============================================================================
// pa_mesh_fetch_flat.sv : flat-port wrapper of the mesh fetch for layout
// ============================================================================

module pa_mesh_fetch_flat
  import pa_pkg::*;
(
    input logic clk_core,
    input logic rst_core_n,

    // ========================================================================
    // Frame control and configuration
    // ========================================================================
    input logic                   frame_flush,
    input logic                   frame_run,
    input logic                   frame_abort,
    input logic [FRAME_NUM_W-1:0] frame_num,
    input eye_cfg_t               cfg,
    input disp_cfg_t              timing_cfg,

    // ========================================================================
    // Mesh row reads
    // ========================================================================
    output logic                  rd_req_valid,
    input  logic                  rd_req_ready,
    output logic [AXI_ADDR_W-1:0] rd_req_addr,
    output logic [ AXI_LEN_W-1:0] rd_req_len,
    output logic [  RD_TAG_W-1:0] rd_req_tag,
    input  logic                  rd_rsp_valid,
    input  logic [  RD_TAG_W-1:0] rd_rsp_tag,
    input  logic [AXI_DATA_W-1:0] rd_rsp_data,
    input  logic                  rd_rsp_last,
    input  logic                  rd_rsp_err,

    // ========================================================================
    // Mesh buffer reads
    // ========================================================================
    input  logic                  coord_rd_en,
    input  logic [MESH_IDX_W-1:0] coord_rd_row,
    input  logic [MESH_IDX_W-1:0] coord_rd_col,
    output mesh_vert_t            coord_rd_top,
    output mesh_vert_t            coord_rd_bottom,
    input  logic [MESH_IDX_W-1:0] coord_release,
    input  logic                  scan_rd_en,
    input  logic [MESH_IDX_W-1:0] scan_rd_row,
    input  logic [MESH_IDX_W-1:0] scan_rd_col,
    output mesh_vert_t            scan_rd_top,
    output mesh_vert_t            scan_rd_bottom,
    output logic [MESH_IDX_W-1:0] rows_ready,

    output logic mesh_err_evt,
    output logic cnt_mesh_beat
);

  pa_frame_if frame ();
  pa_rd_if rd ();
  pa_mesh_if mesh ();

  // ==========================================================================
  // Interface ties
  // ==========================================================================
  assign frame.flush        = frame_flush;
  assign frame.run          = frame_run;
  assign frame.abort        = frame_abort;
  assign frame.frame        = frame_num;

  assign rd_req_valid       = rd.req_valid;
  assign rd_req_addr        = rd.req_addr;
  assign rd_req_len         = rd.req_len;
  assign rd_req_tag         = rd.req_tag;
  assign rd.req_ready       = rd_req_ready;
  assign rd.rsp_valid       = rd_rsp_valid;
  assign rd.rsp_tag         = rd_rsp_tag;
  assign rd.rsp_data        = rd_rsp_data;
  assign rd.rsp_last        = rd_rsp_last;
  assign rd.rsp_err         = rd_rsp_err;

  assign mesh.coord_rd_en   = coord_rd_en;
  assign mesh.coord_rd_row  = coord_rd_row;
  assign mesh.coord_rd_col  = coord_rd_col;
  assign mesh.coord_release = coord_release;
  assign mesh.scan_rd_en    = scan_rd_en;
  assign mesh.scan_rd_row   = scan_rd_row;
  assign mesh.scan_rd_col   = scan_rd_col;
  assign coord_rd_top       = mesh.coord_rd_top;
  assign coord_rd_bottom    = mesh.coord_rd_bottom;
  assign scan_rd_top        = mesh.scan_rd_top;
  assign scan_rd_bottom     = mesh.scan_rd_bottom;
  assign rows_ready         = mesh.rows_ready;

  // ==========================================================================
  // Mesh fetch
  // ==========================================================================
  pa_mesh_fetch u_mesh_fetch (
      .clk          (clk_core),
      .rst_n        (rst_core_n),
      .frame        (frame),
      .cfg          (cfg),
      .disp         (timing_cfg),
      .rd           (rd),
      .mesh         (mesh),
      .mesh_err_evt (mesh_err_evt),
      .cnt_mesh_beat(cnt_mesh_beat)
  );

endmodule
