// ============================================================================
// pa_tile_dir_fv.sv : formal harness for one directory half
// ============================================================================

module pa_tile_dir_fv
  import pa_pkg::*;
  import pa_cache_pkg::*;
#(
    parameter int unsigned FILL_DEPTH = 4,
    parameter int unsigned SEQ_MAX    = 7
) (
    input logic                                  clk,
    input logic                                  flush,
    input logic                                  abort,
    input logic                                  run,
    input logic                                  req_valid,
    input logic       [                     3:0] req_col,
    input logic       [                     1:0] req_row,
    input rtt_id_t                               req_id,
    input logic                                  seq_step,
    input logic                                  retire_step,
    input logic                                  writeback_valid,
    input half_addr_t                            writeback_addr,
    input logic       [                     2:0] writeback_seq,
    input logic                                  pref_valid,
    input logic       [                     3:0] pref_col,
    input logic       [                     1:0] pref_row,
    input logic       [                     1:0] epoch,
    input logic       [                     1:0] pf_stamp,
    input logic       [                     1:0] recent_floor,
    input logic                                  pref_room,
    input logic                                  fill_room,
    input logic       [$clog2(FILL_DEPTH+1)-1:0] fill_count,
    input logic                                  done_valid,
    input half_addr_t                            done_addr,
    input logic                                  done_err
);

  localparam int unsigned Half = 0;

  if (CACHE_SETS != 2) begin : g_bad_size
    $error("pa_tile_dir_fv expects 2 sets a half, from PA_CACHE_SLOTS=32");
  end

  // ==========================================================================
  // Reset
  // ==========================================================================
  logic [1:0] boot = '0;
  logic       rst_n;

  always_ff @(posedge clk) begin
    if (boot != 2'd2) begin
      boot <= boot + 1'b1;
    end
  end

  assign rst_n = boot == 2'd2;

  // ==========================================================================
  // Quads
  // ==========================================================================
  // Demand lookups carry the sequence number of their quad, which never
  // falls. Quads retire in order and never ahead of their lookups, and the
  // count restarts at a flush, as in the sampler. Both counts are kept at
  // the width of SEQ_MAX, so the upper pin bits stay zero.
  localparam int unsigned SeqCountW = $clog2(SEQ_MAX + 1);

  logic [SeqCountW-1:0] seq_count;
  logic [SeqCountW-1:0] retired_count;
  seq_t                 seq;
  seq_t                 retired;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      seq_count     <= '0;
      retired_count <= '0;
    end else begin
      if (seq_step && seq_count != SeqCountW'(SEQ_MAX)) begin
        seq_count <= seq_count + 1'b1;
      end
      if (retire_step && retired_count < seq_count) begin
        retired_count <= retired_count + 1'b1;
      end
    end
  end

  assign seq     = seq_t'(seq_count);
  assign retired = seq_t'(retired_count);

  // ==========================================================================
  // Neighbours
  // ==========================================================================
  // Tiles are taken from 16 columns of this half and 4 rows, 16 tiles to a
  // set. The table writes back only a slot that it holds, with the number
  // of a quad already looked up. A fill completes only a pending slot.
  pa_frame_if frame ();
  pa_fill_done_if fill_done ();

  logic [TILE_X_W-1:0] req_tx;
  logic [TILE_Y_W-1:0] req_ty;
  logic [TILE_X_W-1:0] pref_tx;
  logic [TILE_Y_W-1:0] pref_ty;

  assign req_tx = {TILE_X_W'(req_col), HALF_W'(Half)};
  assign req_ty = TILE_Y_W'(req_row);
  assign pref_tx = {TILE_X_W'(pref_col), HALF_W'(Half)};
  assign pref_ty = TILE_Y_W'(pref_row);

  assign frame.flush = flush;
  assign frame.abort = abort;
  assign frame.run = run;
  assign frame.frame = '0;

  always_comb begin
    if (writeback_valid) begin
      assume (u_half.u_slots.st_held[writeback_addr[HALF_ADDR_W-1:WAY_W]][writeback_addr[WAY_W-1:0]]);
      assume (seq_t'(writeback_seq) <= seq);
    end
    if (done_valid) begin
      assume (u_half.u_slots.st_state[done_addr[HALF_ADDR_W-1:WAY_W]][done_addr[WAY_W-1:0]]
              == SLOT_PENDING);
    end
    assume (fill_count <= FILL_DEPTH);
  end

  assign fill_done.wr_valid    = 1'b0;
  assign fill_done.wr_slot     = '0;
  assign fill_done.wr_data     = '0;
  assign fill_done.done_valid  = done_valid;
  assign fill_done.done_ticket = '0;
  assign fill_done.done_slot   = {HALF_W'(Half), done_addr};
  assign fill_done.done_err    = done_err;

  // ==========================================================================
  // Unit
  // ==========================================================================
  logic                        req_ready;
  logic                        rsp_valid;
  rtt_id_t                     rsp_id;
  half_addr_t                  rsp_addr;
  ticket_t                     rsp_ticket;
  logic                        rsp_pending;
  logic                        stalled;
  logic                        pref_ready;
  logic                        drop_valid;
  logic       [  TILE_X_W-1:0] drop_tx;
  logic       [  TILE_Y_W-1:0] drop_ty;
  seq_t                        drop_seq;
  logic                        dbg_push;
  logic                        dbg_rsp;
  logic       [AXI_DATA_W-1:0] dbg_data;
  logic                        pref_up;
  logic                        pref_down;
  logic                        alloc;
  fill_req_t                   alloc_fill;
  logic                        event_lookup;
  logic                        event_miss;
  logic                        event_prefetch_fill;
  logic                        event_pf_late;
  logic                        busy;

  pa_tile_dir_half #(
      .HALF      (Half),
      .FILL_DEPTH(FILL_DEPTH)
  ) u_half (
      .clk                (clk),
      .rst_n              (rst_n),
      .frame              (frame),
      .fill_done          (fill_done),
      .req_valid          (req_valid),
      .req_ready          (req_ready),
      .req_tx             (req_tx),
      .req_ty             (req_ty),
      .req_id             (req_id),
      .req_seq            (seq),
      .rsp_valid          (rsp_valid),
      .rsp_id             (rsp_id),
      .rsp_addr           (rsp_addr),
      .rsp_ticket         (rsp_ticket),
      .rsp_pending        (rsp_pending),
      .stalled            (stalled),
      .writeback_valid    (writeback_valid),
      .writeback_addr     (writeback_addr),
      .writeback_seq      (seq_t'(writeback_seq)),
      .pref_valid         (pref_valid),
      .pref_ready         (pref_ready),
      .pref_tx            (pref_tx),
      .pref_ty            (pref_ty),
      .drop_valid         (drop_valid),
      .drop_tx            (drop_tx),
      .drop_ty            (drop_ty),
      .drop_seq           (drop_seq),
      .dbg_slot           ('0),
      .dbg_pending        (1'b0),
      .dbg_queued         (1'b0),
      .dbg_push           (dbg_push),
      .dbg_rsp            (dbg_rsp),
      .dbg_data           (dbg_data),
      .epoch              (stamp_t'(epoch)),
      .pf_stamp           (stamp_t'(pf_stamp)),
      .recent_floor       (stamp_t'(recent_floor)),
      .retired            (retired),
      .pref_room          (pref_room),
      .pref_up            (pref_up),
      .pref_down          (pref_down),
      .alloc_ticket       ('0),
      .alloc              (alloc),
      .alloc_fill         (alloc_fill),
      .fill_room          (fill_room),
      .fill_count         (fill_count),
      .event_lookup       (event_lookup),
      .event_miss         (event_miss),
      .event_prefetch_fill(event_prefetch_fill),
      .event_pf_late      (event_pf_late),
      .busy               (busy)
  );

  // ==========================================================================
  // Property
  // ==========================================================================
  pa_tile_dir_prop_chk u_prop (
      .clk             (clk),
      .rst_n           (rst_n),
      .alloc           (u_half.do_alloc),
      .retired         (retired),
      .victim_state    (u_half.u_slots.st_state[u_half.w_set][u_half.victim]),
      .victim_held     (u_half.u_slots.st_held[u_half.w_set][u_half.victim]),
      .victim_pin_valid(u_half.u_slots.st_pin_valid[u_half.w_set][u_half.victim]),
      .victim_pin      (u_half.u_slots.st_pin[u_half.w_set][u_half.victim]),
      .read_valid      (u_half.r_valid),
      .read_set        (u_half.r_set),
      .read_req_set    (u_half.r_req.set),
      .read_ways       (u_half.r_way),
      .slot_state      (u_half.u_slots.st_state),
      .slot_held       (u_half.u_slots.st_held),
      .slot_pin_valid  (u_half.u_slots.st_pin_valid),
      .slot_pin        (u_half.u_slots.st_pin)
  );

  // ==========================================================================
  // Reach
  // ==========================================================================
  // An allocation replaces a valid tile, which needs a full set. A cover
  // this deep is slow to reach with the SMT engines, so the reach task
  // asserts that it never happens and expects a bounded search to fail.
  logic replace_valid;

  assign replace_valid = u_half.do_alloc &&
      u_half.u_slots.st_state[u_half.w_set][u_half.victim] == SLOT_VALID;

`ifdef PA_REACH
  always_comb begin
    if (rst_n) begin
      a_no_replace_valid : assert (!replace_valid);
    end
  end
`endif

endmodule
