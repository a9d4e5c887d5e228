// ============================================================================
// pa_cache_dbg.sv : debug read routing to store and directory
// ============================================================================

module pa_cache_dbg
  import pa_pkg::*;
  import pa_cache_pkg::*;
(
    input logic               clk,
    input logic               rst_n,
          pa_dbg_if.eye       dbg,
          pa_unit_dbg_if.host store,
          pa_unit_dbg_if.host dir
);

  typedef enum logic [1:0] {
    DBG_IDLE   = 2'd0,
    DBG_ISSUE  = 2'd1,
    DBG_WAIT   = 2'd2,
    DBG_REFUSE = 2'd3
  } dbg_state_e;

  dbg_state_e                       state;
  logic                             to_store;
  logic       [UNIT_DBG_ADDR_W-1:0] addr;
  logic                             unused_addr;
  logic                             issued;

  assign unused_addr = ^dbg.req_addr[DBG_ADDR_W-1:UNIT_DBG_ADDR_W];

  assign dbg.req_ready = rst_n && (state == DBG_IDLE);

  assign store.req_valid = (state == DBG_ISSUE) && to_store;
  assign store.req_addr  = addr;
  assign dir.req_valid   = (state == DBG_ISSUE) && !to_store;
  assign dir.req_addr    = addr;

  assign issued = to_store ? store.req_ready : dir.req_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= DBG_IDLE;
    end else begin
      unique case (state)
        DBG_IDLE: begin
          if (dbg.req_valid) begin
            state <= ((dbg.req_target == DBG_TILE_STORE) || (dbg.req_target == DBG_DIRECTORY))
                ? DBG_ISSUE : DBG_REFUSE;
          end
        end
        DBG_ISSUE: begin
          if (issued) begin
            state <= DBG_WAIT;
          end
        end
        DBG_WAIT: begin
          if (to_store ? store.rsp_valid : dir.rsp_valid) begin
            state <= DBG_IDLE;
          end
        end
        DBG_REFUSE: begin
          state <= DBG_IDLE;
        end
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (dbg.req_valid && dbg.req_ready) begin
      to_store <= dbg.req_target == DBG_TILE_STORE;
      addr     <= dbg.req_addr[UNIT_DBG_ADDR_W-1:0];
    end
  end

  // Targets served outside the cache are refused here
  assign dbg.rsp_valid = ((state == DBG_WAIT) && (to_store ? store.rsp_valid : dir.rsp_valid))
      || (state == DBG_REFUSE);
  assign dbg.rsp_err = state == DBG_REFUSE;
  assign dbg.rsp_data = (state == DBG_REFUSE) ? '0 : (to_store ? store.rsp_data : dir.rsp_data);

endmodule
