// ============================================================================
// pa_dbg_route_chk.sv : debug window handshake checks for pa_dbg_route
// ============================================================================

module pa_dbg_route_chk
  import pa_pkg::*;
(
    input logic                         clk,
    input logic                         rst_n,
    input logic                         req_valid,
    input logic                         req_ready,
    input dbg_target_e                  req_target,
    input logic        [DBG_ADDR_W-1:0] req_addr,
    input logic                         rsp_valid,
    input logic                         mem_req_valid,
    input logic                         mem_req_ready,
    input logic                         mem_done,
    input logic                         cache_req_valid,
    input logic                         cache_req_ready,
    input logic                         cache_rsp_valid,
    input logic                         hdr_req_valid,
    input logic                         hdr_req_ready,
    input logic                         hdr_rsp_valid
);

  // Requests taken by a target and responses still owed to the register file
  logic [1:0] owed;
  logic       taken;
  logic       target_taken;
  logic       answered;

  assign taken = req_valid && req_ready;
  assign target_taken = (mem_req_valid && mem_req_ready) || (cache_req_valid && cache_req_ready)
      || (hdr_req_valid && hdr_req_ready);
  assign answered = mem_done || cache_rsp_valid || hdr_rsp_valid;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      owed <= '0;
    end else begin
      owed <= owed + 2'(target_taken) - 2'(answered);
    end
  end

  // ==========================================================================
  // Request
  // ==========================================================================
  a_req_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      req_valid && !req_ready |=> req_valid && $stable(
      req_target
  ) && $stable(
      req_addr
  ))
  else $error("pa_dbg_route: debug request withdrawn or changed before it was taken");

  a_one_target :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {mem_req_valid, cache_req_valid, hdr_req_valid}
  ))
  else $error("pa_dbg_route: debug request offered to more than one target");

  a_taken_by_its_target :
  assert property (@(posedge clk) disable iff (!rst_n) taken == target_taken)
  else $error("pa_dbg_route: request handshake and target handshake disagree");

  // ==========================================================================
  // Response
  // ==========================================================================
  a_one_source :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {mem_done, cache_rsp_valid, hdr_rsp_valid}
  ))
  else $error("pa_dbg_route: two debug responses in one clock");

  a_single_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n) owed <= 2'd1)
  else $error("pa_dbg_route: second debug request taken before the first answered");

  a_no_unrequested_response :
  assert property (@(posedge clk) disable iff (!rst_n) answered |-> (owed == 2'd1) || target_taken)
  else $error("pa_dbg_route: debug response without a request");

  a_response_registered :
  assert property (@(posedge clk) disable iff (!rst_n) answered |=> rsp_valid)
  else $error("pa_dbg_route: debug response lost on the way to the register file");

endmodule
