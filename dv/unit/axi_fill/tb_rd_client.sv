// ============================================================================
// tb_rd_client.sv : row read client model with response checks
// ============================================================================

module tb_rd_client
  import pa_pkg::*;
  import tb_axi_fill_pkg::*;
#(
    parameter string                        NAME      = "client",
    parameter int unsigned                  TAGS      = 1,
    parameter int unsigned                  MAX_BEATS = 1,
    parameter logic        [AXI_ADDR_W-1:0] BASE      = '0
) (
    input  logic           clk,
    input  logic           rst_n,
    input  logic           enable,
    input  int unsigned    rate,
           pa_rd_if.client rd,
    output int             issued = 0,
    output int             completed = 0,
    output int             errors = 0,
    output logic           idle
);

  localparam int unsigned PageBytes = 4096;

  logic [      TAGS-1:0] busy;
  logic [AXI_ADDR_W-1:0] tag_addr  [TAGS];
  int                    tag_len   [TAGS];
  int                    tag_beat  [TAGS];

  logic                  req_valid;
  logic [AXI_ADDR_W-1:0] req_addr;
  logic [ AXI_LEN_W-1:0] req_len;
  logic [  RD_TAG_W-1:0] req_tag;

  assign rd.req_valid = req_valid;
  assign rd.req_addr  = req_addr;
  assign rd.req_len   = req_len;
  assign rd.req_tag   = req_tag;
  assign idle         = (busy == '0) && !req_valid;

  function automatic int free_tag();
    for (int t = 0; t < TAGS; t++) begin
      if (!busy[t]) begin
        return t;
      end
    end
    return -1;
  endfunction

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy      <= '0;
      req_valid <= 1'b0;
    end else begin
      logic [TAGS-1:0] busy_next;
      busy_next = busy;

      // Responses
      if (rd.rsp_valid) begin
        int                    t;
        logic [AXI_ADDR_W-1:0] beat_addr;
        logic [           1:0] resp;
        t = int'(rd.rsp_tag);
        if (t >= TAGS || !busy[t]) begin
          $error("%s: beat for idle tag %0d", NAME, t);
          errors <= errors + 1;
        end else begin
          beat_addr = tag_addr[t] + AXI_ADDR_W'(32 * tag_beat[t]);
          resp      = row_resp(beat_addr);
          if (rd.rsp_data !== row_pattern(
                  beat_addr
              ) || rd.rsp_err !== resp[1] || rd.rsp_last !== (tag_beat[t] == tag_len[t])) begin
            $error("%s: tag %0d beat %0d of %0d wrong (err %0b last %0b)", NAME, t, tag_beat[t],
                   tag_len[t] + 1, rd.rsp_err, rd.rsp_last);
            errors <= errors + 1;
          end
          tag_beat[t] <= tag_beat[t] + 1;
          if (rd.rsp_last) begin
            busy_next[t] = 1'b0;
            completed <= completed + 1;
          end
        end
      end

      // Requests
      if (req_valid && rd.req_ready) begin
        busy_next[req_tag] = 1'b1;
        tag_addr[req_tag] <= req_addr;
        tag_len[req_tag]  <= int'(req_len);
        tag_beat[req_tag] <= 0;
        issued            <= issued + 1;
        req_valid         <= 1'b0;
      end else if (!req_valid && enable && $urandom_range(0, 99) < rate) begin
        int t;
        t = free_tag();
        if (t >= 0) begin
          int unsigned offset;
          int unsigned beats;
          beats  = $urandom_range(1, MAX_BEATS);
          offset = 32 * $urandom_range(0, PageBytes / 32 - 1);
          if (offset + 32 * beats > PageBytes) begin
            offset = PageBytes - 32 * beats;
          end
          req_valid <= 1'b1;
          req_tag   <= RD_TAG_W'(t);
          req_len   <= AXI_LEN_W'(beats - 1);
          req_addr  <= BASE + AXI_ADDR_W'(PageBytes * $urandom_range(0, 255)) + AXI_ADDR_W'(offset);
        end
      end
      busy <= busy_next;
    end
  end


endmodule
