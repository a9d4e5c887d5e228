// ============================================================================
// pa_mesh_fetch_chk.sv : mesh fetch request, ring and residency checks
// ============================================================================

module pa_mesh_fetch_chk
  import pa_pkg::*;
#(
    parameter int unsigned RING_DEPTH   = 32,
    parameter int unsigned WINDOW_WORDS = 16,
    parameter int unsigned ROW_SLOTS    = 4
) (
    input logic                              clk,
    input logic                              rst_n,
    input logic                              flush,
    input logic                              run,
    input logic                              abort,
    input logic                              mesh_on,
    input logic                              req_valid,
    input logic                              req_ready,
    input logic [            AXI_ADDR_W-1:0] req_addr,
    input logic [             AXI_LEN_W-1:0] req_len,
    input logic [              RD_TAG_W-1:0] req_tag,
    input logic                              rsp_valid,
    input logic [              RD_TAG_W-1:0] rsp_tag,
    input logic [              MESH_IDS-1:0] tag_busy,
    input logic [      $clog2(RING_DEPTH):0] ring_used,
    input logic                              ring_write,
    input logic                              ring_write_landed,
    input logic                              ring_read,
    input logic                              ring_read_landed,
    input logic [$clog2(WINDOW_WORDS+1)-1:0] window_count,
    input logic                              emit,
    input logic [            MESH_IDX_W-1:0] extract_row,
    input logic [            MESH_IDX_W-1:0] release_q,
    input logic [            MESH_IDX_W-1:0] rows_ready,
    input logic                              mesh_err_evt,
    input logic                              coord_rd_en,
    input logic [            MESH_IDX_W-1:0] coord_rd_row,
    input logic [            MESH_IDX_W-1:0] coord_rd_col,
    input logic [            MESH_IDX_W-1:0] coord_release,
    input logic                              scan_rd_en,
    input logic [            MESH_IDX_W-1:0] scan_rd_row,
    input logic [            MESH_IDX_W-1:0] scan_rd_col
);

  localparam longint unsigned PageBytes = 64'(2 ** AXI_4KB_SHIFT);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // ==========================================================================
  // Requests
  // ==========================================================================
  a_req_tag :
  assert property (req_valid |-> req_tag < RD_TAG_W'(MESH_IDS) && !tag_busy[req_tag[0]])
  else $error("mesh request on a busy or foreign tag");

  a_req_burst :
  assert property (req_valid |-> 32'(req_len) < MAX_ROW_BEATS)
  else $error("mesh request longer than a row burst");

  a_req_page :
  assert property (req_valid |->
      (64'(req_addr) & (PageBytes - 1)) + (64'(req_len) + 1) * AXI_BEAT_BYTES <= PageBytes)
  else $error("mesh request crosses a 4 KB boundary");

  a_req_takes_tag :
  assert property (req_valid && req_ready |=> tag_busy[$past(req_tag[0])])
  else $error("accepted mesh request left its tag free");

  a_req_aligned :
  assert property (req_valid |-> req_addr[$clog2(AXI_BEAT_BYTES)-1:0] == '0)
  else $error("mesh request not beat aligned");

  a_req_room :
  assert property (req_valid |-> 32'(ring_used) + 32'(req_len) + 1 <= RING_DEPTH)
  else $error("mesh request without reserved ring space");

  a_req_quiet :
  assert property (abort || !run || !mesh_on |-> !req_valid)
  else $error("mesh request while aborted, stopped or disabled");

  // ==========================================================================
  // Beats and ring
  // ==========================================================================
  a_rsp_tag :
  assert property (rsp_valid && !abort |-> rsp_tag < RD_TAG_W'(MESH_IDS) && tag_busy[rsp_tag[0]])
  else $error("mesh beat for a tag that is not outstanding");

  a_ring_bound :
  assert property (32'(ring_used) <= RING_DEPTH)
  else $error("mesh ring overcommitted");

  a_ring_once :
  assert property (ring_write |-> !ring_write_landed)
  else $error("mesh beat overwrote an unread ring entry");

  a_ring_read :
  assert property (ring_read |-> ring_read_landed)
  else $error("mesh ring read before its beat landed");

  // ==========================================================================
  // Extraction and residency
  // ==========================================================================
  a_window_bound :
  assert property (32'(window_count) <= WINDOW_WORDS)
  else $error("mesh word window overflow");

  a_emit_words :
  assert property (emit |-> 32'(window_count) >= MESH_VERT_W / 32)
  else $error("vertex emitted from a partial window");

  a_emit_slot :
  assert property (emit |-> 32'(extract_row) < 32'(release_q) + ROW_SLOTS)
  else $error("vertex written over a row still in use");

  a_ready_bound :
  assert property (mesh_on && !flush && !abort |-> 32'(rows_ready) < 32'(release_q) + ROW_SLOTS)
  else $error("more rows reported than the buffer holds");

  a_ready_range :
  assert property (32'(rows_ready) <= MESH_CELLS)
  else $error("rows_ready beyond the last cell row");

  a_ready_off :
  assert property (!mesh_on && !flush |-> 32'(rows_ready) == MESH_CELLS)
  else $error("rows_ready below the full mesh with the mesh off");

  a_ready_grows :
  assert property (!flush |=> flush || rows_ready >= $past(rows_ready))
  else $error("rows_ready fell without a flush");

  a_err_mesh_on :
  assert property (mesh_err_evt |-> mesh_on)
  else $error("mesh error event with the mesh off");

  // ==========================================================================
  // Reader rules
  // ==========================================================================
  a_coord_resident :
  assert property (coord_rd_en && !abort |->
      coord_rd_row < rows_ready && 32'(coord_rd_col) < MESH_VERTS)
  else $error("coordinate port read outside the resident rows");

  a_coord_released :
  assert property (coord_rd_en && !abort |-> coord_rd_row >= coord_release)
  else $error("coordinate port read a released row");

  a_scan_resident :
  assert property (scan_rd_en && !abort |->
      scan_rd_row < rows_ready && scan_rd_row >= coord_release && 32'(scan_rd_col) < MESH_VERTS)
  else $error("scan port read outside the resident rows");

  a_release_grows :
  assert property (!flush && !abort |=> flush || abort || coord_release >= $past(coord_release))
  else $error("coord_release fell within a frame");

endmodule
