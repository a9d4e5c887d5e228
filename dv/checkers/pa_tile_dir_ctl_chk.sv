// ============================================================================
// pa_tile_dir_ctl_chk.sv : ticket, debug read and prefetch count checks
// ============================================================================

module pa_tile_dir_ctl_chk
  import pa_pkg::*;
  import pa_cache_pkg::*;
#(
    parameter int unsigned PREF_COUNT_W = 11
) (
    input logic                       clk,
    input logic                       rst_n,
    input logic                       flush,
    input logic                       discard,
    input logic    [CACHE_HALVES-1:0] alloc,
    input ticket_t [CACHE_HALVES-1:0] alloc_ticket,
    input ticket_t                    next_ticket,
    input ticket_t                    next_plus_one,
    input ticket_t                    next_plus_two,
    input logic                       dbg_req_valid,
    input logic                       dbg_req_ready,
    input logic                       dbg_rsp_valid,
    input logic                       dbg_pending,
    input logic                       dbg_queued,
    input logic    [CACHE_HALVES-1:0] dbg_push,
    input logic    [CACHE_HALVES-1:0] dbg_rsp,
    input logic    [PREF_COUNT_W-1:0] pref_count,
    input logic    [CACHE_HALVES-1:0] pref_up,
    input logic    [CACHE_HALVES-1:0] pref_down
);

  // ==========================================================================
  // Tickets
  // ==========================================================================
  a_lookahead :
  assert property (@(posedge clk) disable iff (!rst_n)
      next_plus_one == next_ticket + ticket_t'(1) && next_plus_two == next_ticket + ticket_t'(2))
  else
    $error(
        "dir ctl: ticket lookahead %0d %0d after %0d", next_plus_one, next_plus_two, next_ticket
    );

  a_alloc_tickets :
  assert property (@(posedge clk) disable iff (!rst_n)
      alloc_ticket[0] == next_ticket
      && alloc_ticket[1] == next_ticket + ticket_t'(alloc[0]))
  else
    $error(
        "dir ctl: allocation tickets %0d %0d from %0d",
        alloc_ticket[0],
        alloc_ticket[1],
        next_ticket
    );

  a_tickets_consecutive :
  assert property (@(posedge clk) disable iff (!rst_n || flush) $past(
      rst_n && !flush
  ) |-> next_ticket == $past(
      next_ticket
  ) + ticket_t'($past(
      alloc[0]
  )) + ticket_t'($past(
      alloc[1]
  )))
  else $error("dir ctl: next ticket %0d does not follow the allocations", next_ticket);

  // ==========================================================================
  // Debug reads
  // ==========================================================================
  a_dbg_no_accept_in_reset :
  assert property (@(posedge clk) !rst_n |-> !dbg_req_ready)
  else $error("dir ctl: debug request accepted in reset");

  a_dbg_one_open :
  assert property (@(posedge clk) disable iff (!rst_n) dbg_pending |-> !dbg_req_ready)
  else $error("dir ctl: second debug read accepted while one is open");

  a_dbg_rsp_open :
  assert property (@(posedge clk) disable iff (!rst_n) (|dbg_rsp) |-> dbg_pending)
  else $error("dir ctl: debug response without an open read");

  a_dbg_rsp_one_half :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(dbg_rsp))
  else $error("dir ctl: both halves answer one debug read");

  a_dbg_queue_open :
  assert property (@(posedge clk) disable iff (!rst_n) dbg_queued |-> dbg_pending)
  else $error("dir ctl: debug read queued without an open read");

  a_dbg_push_open :
  assert property (@(posedge clk) disable iff (!rst_n) (|dbg_push) |-> dbg_pending)
  else $error("dir ctl: debug read queued in a half without an open read");

  a_dbg_rsp_follows :
  assert property (@(posedge clk) disable iff (!rst_n) dbg_rsp_valid |-> $past(|dbg_rsp))
  else $error("dir ctl: debug response valid without a half response");

  // ==========================================================================
  // Prefetched-unreferenced count
  // ==========================================================================
  a_pref_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      (PREF_COUNT_W + 1)'(pref_count) + (PREF_COUNT_W + 1)'(pref_up[0])
      + (PREF_COUNT_W + 1)'(pref_up[1])
      >= (PREF_COUNT_W + 1)'(pref_down[0]) + (PREF_COUNT_W + 1)'(pref_down[1]))
  else $error("dir ctl: prefetched-unreferenced count %0d would underflow", pref_count);

  a_pref_bound :
  assert property (@(posedge clk) disable iff (!rst_n) pref_count <= PREF_COUNT_W'(CACHE_SLOTS))
  else $error("dir ctl: prefetched-unreferenced count %0d above the slot count", pref_count);

  c_dbg_discarded :
  cover property (@(posedge clk) disable iff (!rst_n) dbg_queued && discard);

  c_two_allocs :
  cover property (@(posedge clk) disable iff (!rst_n) alloc == '1);

endmodule
