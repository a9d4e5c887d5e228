// ============================================================================
// pa_tile_store_chk.sv : bank port sharing checks of the tile store
// ============================================================================

module pa_tile_store_chk
  import pa_pkg::*;
  import pa_cache_pkg::*;
(
    input logic                                                     clk,
    input logic                                                     rst_n,
    input logic [CACHE_HALVES-1:0]                                  fill_half,
    input logic [      NUM_CH-1:0][CACHE_HALVES-1:0][ROW_PAIRS-1:0] rd_en,
    input logic                                                     dbg_go,
    input logic [      SLOT_W-1:0]                                  dbg_slot,
    input logic                                                     dbg_req,
    input logic                                                     dbg_rsp
);

  int outstanding;

  for (genvar h = 0; h < CACHE_HALVES; h++) begin : g_half
    a_fill_alone :
    assert property (@(posedge clk) disable iff (!rst_n)
        fill_half[h] |-> (rd_en[0][h] | rd_en[1][h] | rd_en[2][h]) == '0)
    else $error("store: read and fill write on half %0d in one clock", h);
  end

  a_debug_not_under_fill :
  assert property (@(posedge clk) disable iff (!rst_n) dbg_go |-> !fill_half[dbg_slot[SLOT_W-1]])
  else $error("store: debug read during a fill write on its half");

  a_debug_alone :
  assert property (@(posedge clk) disable iff (!rst_n) dbg_go |-> rd_en == '0)
  else $error("store: debug read and sampler read in one clock");

  // One response per request
  always @(posedge clk) begin
    if (!rst_n) begin
      outstanding <= 0;
    end else begin
      outstanding <= outstanding + int'(dbg_req) - int'(dbg_rsp);
      a_rsp_after_req :
      assert (!dbg_rsp || outstanding + int'(dbg_req) > 0)
      else $error("store: debug response without a request");
    end
  end

  c_debug_waits :
  cover property (@(posedge clk) dbg_req ##1 fill_half != '0);

endmodule
