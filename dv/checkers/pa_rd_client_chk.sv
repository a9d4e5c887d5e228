// ============================================================================
// pa_rd_client_chk.sv : request hold checks for a read client
// ============================================================================

module pa_rd_client_chk #(
    parameter int unsigned ADDR_W = 40,
    parameter int unsigned LEN_W  = 8,
    parameter int unsigned TAG_W  = 6
) (
    input logic              clk,
    input logic              rst_n,
    input logic              withdraw_ok,
    input logic              req_valid,
    input logic              req_ready,
    input logic [ADDR_W-1:0] req_addr,
    input logic [ LEN_W-1:0] req_len,
    input logic [ TAG_W-1:0] req_tag
);

  // A request that waits for its grant keeps valid and its fields until it is
  // taken. Only a client whose frame is being aborted or flushed may drop it.
  a_req_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      req_valid && !req_ready && !withdraw_ok |=> withdraw_ok || req_valid)
  else $error("read request withdrawn before its grant");

  a_req_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      req_valid && !req_ready && !withdraw_ok |=> withdraw_ok
      || ($stable(
      req_addr
  ) && $stable(
      req_len
  ) && $stable(
      req_tag
  )))
  else
    $error(
        "read request changed before its grant (addr %h len %0d tag %0d, was %h %0d %0d)",
        req_addr,
        req_len,
        req_tag,
        $past(
            req_addr
        ),
        $past(
            req_len
        ),
        $past(
            req_tag
        )
    );

endmodule
