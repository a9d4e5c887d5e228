// ============================================================================
// pa_fill_ring_chk.sv : fill ring ordering and occupancy checks
// ============================================================================

module pa_fill_ring_chk
  import pa_pkg::*;
(
    input logic                                        clk,
    input logic                                        rst_n,
    input logic                                        flush,
    input logic                                        abort,
    input logic                                        req_valid,
    input logic                                        req_ready,
    input fill_req_t                                   req_data,
    input logic                                        alloc,
    input logic      [  $clog2(FILL_RING_ENTRIES)-1:0] alloc_ptr,
    input logic      [  $clog2(FILL_RING_ENTRIES)-1:0] head_ptr,
    input logic      [$clog2(FILL_RING_ENTRIES+1)-1:0] used,
    input logic                                        res_valid,
    input logic      [  $clog2(FILL_RING_ENTRIES)-1:0] res_entry,
    input logic                                        res_err,
    input logic                                        rsp_valid,
    input logic      [  $clog2(FILL_RING_ENTRIES)-1:0] rsp_entry,
    input logic                                        rsp_last,
    input logic                                        head_valid,
    input logic                                        head_pop,
    input logic                                        rd_en
);

  localparam int unsigned Entries = FILL_RING_ENTRIES;

  // ==========================================================================
  // Shadow entry state
  // ==========================================================================
  logic [ Entries-1:0] occupied;
  logic [ Entries-1:0] has_result;
  logic [ Entries-1:0] reading;
  logic [         3:0] beats       [Entries];
  logic [TICKET_W-1:0] next_ticket;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      occupied    <= '0;
      has_result  <= '0;
      reading     <= '0;
      next_ticket <= '0;
    end else begin
      if (req_valid && req_ready && !abort) begin
        next_ticket <= next_ticket + 1'b1;
      end
      if (alloc) begin
        occupied[alloc_ptr]   <= 1'b1;
        has_result[alloc_ptr] <= 1'b0;
        reading[alloc_ptr]    <= 1'b0;
        beats[alloc_ptr]      <= '0;
      end
      if (res_valid) begin
        has_result[res_entry] <= 1'b1;
        reading[res_entry]    <= !res_err;
      end
      if (rsp_valid) begin
        beats[rsp_entry] <= beats[rsp_entry] + 1'b1;
        if (rsp_last) begin
          reading[rsp_entry] <= 1'b0;
        end
      end
      if (head_pop) begin
        occupied[head_ptr] <= 1'b0;
      end
    end
  end

  // ==========================================================================
  // Requests
  // ==========================================================================
  a_ticket_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      req_valid && req_ready && !abort |-> req_data.ticket == next_ticket)
  else $error("pa_fill_ring: ticket %0d where %0d was due", req_data.ticket, next_ticket);

  a_used_bound :
  assert property (@(posedge clk) disable iff (!rst_n) used <= Entries)
  else $error("pa_fill_ring: %0d entries in use", used);

  a_alloc_free :
  assert property (@(posedge clk) disable iff (!rst_n) alloc |-> !occupied[alloc_ptr])
  else $error("pa_fill_ring: entry %0d allocated twice", alloc_ptr);

  // ==========================================================================
  // Header results and beats
  // ==========================================================================
  a_result_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      res_valid |-> occupied[res_entry] && !has_result[res_entry])
  else $error("pa_fill_ring: unexpected header result for entry %0d", res_entry);

  a_beat_expected :
  assert property (@(posedge clk) disable iff (!rst_n)
      rsp_valid |-> rsp_entry < Entries && occupied[rsp_entry] && reading[rsp_entry])
  else $error("pa_fill_ring: beat for entry %0d that has no read", rsp_entry);

  a_beat_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      rsp_valid |-> beats[rsp_entry] < SECTORS_PER_TILE)
  else $error("pa_fill_ring: more than 8 beats for entry %0d", rsp_entry);

  // ==========================================================================
  // Release
  // ==========================================================================
  a_pop_head :
  assert property (@(posedge clk) disable iff (!rst_n) head_pop |-> head_valid)
  else $error("pa_fill_ring: pop without a complete head");

  a_read_head :
  assert property (@(posedge clk) disable iff (!rst_n) rd_en |-> head_valid)
  else $error("pa_fill_ring: beat read without a complete head");

  a_head_complete :
  assert property (@(posedge clk) disable iff (!rst_n)
      head_valid |-> occupied[head_ptr] && has_result[head_ptr] && !reading[head_ptr])
  else $error("pa_fill_ring: head %0d offered before its data", head_ptr);

endmodule
