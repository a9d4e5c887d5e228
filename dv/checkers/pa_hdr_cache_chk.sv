// ============================================================================
// pa_hdr_cache_chk.sv : header cache lookup and MSHR checks
// ============================================================================

module pa_hdr_cache_chk
  import pa_pkg::*;
(
    input logic                                 clk,
    input logic                                 rst_n,
    input logic                                 flush,
    input logic                                 abort,
    input logic                                 lk_valid,
    input logic                                 lk_ready,
    input logic [$clog2(FILL_RING_ENTRIES)-1:0] lk_entry,
    input logic                                 res_valid,
    input logic [$clog2(FILL_RING_ENTRIES)-1:0] res_entry,
    input logic [                          3:0] way_hit,
    input logic                                 do_miss,
    input logic                                 do_merge,
    input logic                                 victim_open,
    input logic                                 hreq_in_ready,
    input logic                                 tile_push,
    input logic                                 tile_in_ready,
    input logic                                 fill_valid,
    input logic [          $clog2(HDR_IDS)-1:0] fill_mshr,
    input logic [                  HDR_IDS-1:0] mshr_active,
    input logic [                  HDR_IDS-1:0] mshr_done,
    input logic                                 merge_target_ok,
    input logic                                 dbg_req,
    input logic                                 dbg_rsp,
    input logic                                 dbg_pending,
    input logic                                 stage1_go
);

  localparam int unsigned Entries = FILL_RING_ENTRIES;

  // ==========================================================================
  // One result per lookup
  // ==========================================================================
  logic [Entries-1:0] waiting;

  always_ff @(posedge clk) begin
    if (!rst_n || flush || abort) begin
      waiting <= '0;
    end else begin
      if (res_valid) begin
        waiting[res_entry] <= 1'b0;
      end
      if (lk_valid && lk_ready) begin
        waiting[lk_entry] <= 1'b1;
      end
    end
  end

  a_lookup_fresh :
  assert property (@(posedge clk) disable iff (!rst_n || abort)
      lk_valid && lk_ready |-> !waiting[lk_entry])
  else $error("pa_hdr_cache: entry %0d looked up twice", lk_entry);

  a_result_once :
  assert property (@(posedge clk) disable iff (!rst_n || abort) res_valid |-> waiting[res_entry])
  else $error("pa_hdr_cache: result for entry %0d without a lookup", res_entry);

  // ==========================================================================
  // Tags and replacement
  // ==========================================================================
  a_single_hit :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(way_hit))
  else $error("pa_hdr_cache: sector held in two ways");

  a_victim_unlocked :
  assert property (@(posedge clk) disable iff (!rst_n) do_miss |-> victim_open)
  else $error("pa_hdr_cache: locked line chosen as victim");

  a_merge_pending :
  assert property (@(posedge clk) disable iff (!rst_n) do_merge |-> merge_target_ok)
  else $error("pa_hdr_cache: merge onto a line with no read in flight");

  // ==========================================================================
  // Queues and MSHRs
  // ==========================================================================
  a_hreq_room :
  assert property (@(posedge clk) disable iff (!rst_n) do_miss |-> hreq_in_ready)
  else $error("pa_hdr_cache: header read queue full");

  a_tile_room :
  assert property (@(posedge clk) disable iff (!rst_n || flush || abort) tile_push |-> tile_in_ready)
  else $error("pa_hdr_cache: tile request queue overflow");

  a_fill_expected :
  assert property (@(posedge clk) disable iff (!rst_n)
      fill_valid |-> mshr_active[fill_mshr] && !mshr_done[fill_mshr])
  else $error("pa_hdr_cache: sector for idle MSHR %0d", fill_mshr);

  // ==========================================================================
  // Debug reads
  // ==========================================================================
  logic       dbg_open;
  logic [1:0] dbg_age;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      dbg_open <= 1'b0;
      dbg_age  <= '0;
    end else if (dbg_req) begin
      dbg_open <= 1'b1;
      dbg_age  <= '0;
    end else if (dbg_rsp) begin
      dbg_open <= 1'b0;
    end else if (dbg_open && (dbg_age != '1)) begin
      dbg_age <= dbg_age + 1'b1;
    end
  end

  a_dbg_one_open :
  assert property (@(posedge clk) disable iff (!rst_n) dbg_req |-> !dbg_open)
  else $error("pa_hdr_cache: debug read taken while one is open");

  a_dbg_rsp_expected :
  assert property (@(posedge clk) disable iff (!rst_n) dbg_rsp |-> dbg_open)
  else $error("pa_hdr_cache: debug response without a request");

  // The response comes at most three clocks after the request is taken
  a_dbg_bound :
  assert property (@(posedge clk) disable iff (!rst_n) dbg_open && (dbg_age == 2'd2) |-> dbg_rsp)
  else $error("pa_hdr_cache: debug read not answered within 3 clocks");

  a_dbg_holds_stage1 :
  assert property (@(posedge clk) disable iff (!rst_n) dbg_pending |-> !stage1_go)
  else $error("pa_hdr_cache: header lookup went ahead of a waiting debug read");

endmodule
