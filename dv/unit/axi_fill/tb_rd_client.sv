// ============================================================================
// tb_rd_client.sv : row read client model with response checks
// ============================================================================

// Up to depth reads, at most DEPTH, can be in flight on one tag. Their beats
// must return in the order in which the reads were requested. A client of
// one read per tag presents, with reuse, a tag whose read is still
// outstanding, and the engine must hold that request until the last beat of
// the read has been delivered.
module tb_rd_client
  import pa_pkg::*;
  import tb_axi_fill_pkg::*;
#(
    parameter string                        NAME      = "client",
    parameter int unsigned                  TAGS      = 1,
    parameter int unsigned                  DEPTH     = 1,
    parameter int unsigned                  MAX_BEATS = 1,
    parameter logic        [AXI_ADDR_W-1:0] BASE      = '0
) (
    input  logic           clk,
    input  logic           rst_n,
    input  logic           enable,
    input  int unsigned    rate,
    input  int unsigned    depth,
    input  logic           reuse,
           pa_rd_if.client rd,
    output int             issued = 0,
    output int             completed = 0,
    output int             errors = 0,
    output int             deepest = 0,
    output int             held = 0,
    output logic           waiting,
    output logic           idle
);

  localparam int unsigned PageBytes = 4096;
  localparam int unsigned Slots = (DEPTH > 1) ? DEPTH : 2;

  int                    count     [TAGS];
  int                    head      [TAGS];
  logic [AXI_ADDR_W-1:0] read_addr [TAGS] [Slots];
  int                    read_len  [TAGS] [Slots];
  int                    beat      [TAGS];

  logic                  req_valid;
  logic [AXI_ADDR_W-1:0] req_addr;
  logic [ AXI_LEN_W-1:0] req_len;
  logic [  RD_TAG_W-1:0] req_tag;
  logic                  quiet;
  logic                  req_held;

  assign rd.req_valid = req_valid;
  assign rd.req_addr  = req_addr;
  assign rd.req_len   = req_len;
  assign rd.req_tag   = req_tag;
  assign idle         = quiet && !req_valid;
  assign waiting      = DEPTH == 1 && req_valid && count[req_tag] != 0;

  always_comb begin
    quiet = 1'b1;
    for (int t = 0; t < TAGS; t++) begin
      if (count[t] != 0) quiet = 1'b0;
    end
  end

  // The first tag with room for one more read, searched from a random tag
  // when a tag takes several reads
  function automatic int free_tag();
    int first;
    int limit;
    first = (depth > 1 || reuse) ? int'($urandom_range(0, TAGS - 1)) : 0;
    limit = (DEPTH == 1) ? (reuse ? 2 : 1) : ((depth < DEPTH) ? int'(depth) : DEPTH);
    for (int k = 0; k < TAGS; k++) begin
      int t;
      t = (first + k) % TAGS;
      if (count[t] < limit) begin
        return t;
      end
    end
    return -1;
  endfunction

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int t = 0; t < TAGS; t++) begin
        count[t] <= 0;
        head[t]  <= 0;
        beat[t]  <= 0;
      end
      req_valid <= 1'b0;
      req_held  <= 1'b0;
    end else begin
      int count_next[TAGS];
      count_next = count;

      // Responses, checked against the oldest read of their tag
      if (rd.rsp_valid) begin
        int                    t;
        logic [AXI_ADDR_W-1:0] beat_addr;
        logic [           1:0] resp;
        t = int'(rd.rsp_tag);
        if (t >= TAGS || count[t] == 0) begin
          $error("%s: beat for idle tag %0d", NAME, t);
          errors <= errors + 1;
        end else begin
          beat_addr = read_addr[t][head[t]] + AXI_ADDR_W'(32 * beat[t]);
          resp      = row_resp(beat_addr);
          if (rd.rsp_data !== row_pattern(
                  beat_addr
              ) || rd.rsp_err !== resp[1] ||
                  rd.rsp_last !== (beat[t] == read_len[t][head[t]])) begin
            $error("%s: tag %0d beat %0d of %0d wrong (err %0b last %0b)", NAME, t, beat[t],
                   read_len[t][head[t]] + 1, rd.rsp_err, rd.rsp_last);
            errors <= errors + 1;
          end
          if (rd.rsp_last) begin
            beat[t] <= 0;
            head[t] <= (head[t] + 1) % Slots;
            count_next[t] = count_next[t] - 1;
            completed <= completed + 1;
          end else begin
            beat[t] <= beat[t] + 1;
          end
        end
      end

      // Requests
      if (waiting && !rd.req_ready) begin
        req_held <= 1'b1;
      end
      if (req_valid && rd.req_ready) begin
        int t;
        int slot;
        t = int'(req_tag);
        slot = (head[t] + count[t]) % Slots;
        if (DEPTH == 1 && count[t] != 0) begin
          $error("%s: tag %0d taken while its read is outstanding", NAME, t);
          errors <= errors + 1;
        end
        if (req_held) begin
          held <= held + 1;
        end
        req_held <= 1'b0;
        read_addr[t][slot] <= req_addr;
        read_len[t][slot] <= int'(req_len);
        count_next[t] = count_next[t] + 1;
        if (count_next[t] > deepest) begin
          deepest <= count_next[t];
        end
        issued    <= issued + 1;
        req_valid <= 1'b0;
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
      count <= count_next;
    end
  end

endmodule
