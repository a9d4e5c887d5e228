// ============================================================================
// pa_layer_fetch_chk.sv : layer fetch request, FIFO and abort checks
// ============================================================================

module pa_layer_fetch_chk
  import pa_pkg::*;
#(
    parameter int unsigned FIFO_DEPTH = 384
) (
    input logic                                                         clk,
    input logic                                                         rst_n,
    input logic                                                         flush,
    input logic                                                         run,
    input logic                                                         abort,
    input eye_cfg_t                                                     cfg,
    input disp_cfg_t                                                    disp,
    input logic                                                         req_valid,
    input logic                                                         req_ready,
    input logic      [         AXI_ADDR_W-1:0]                          req_addr,
    input logic      [          AXI_LEN_W-1:0]                          req_len,
    input logic      [           RD_TAG_W-1:0]                          req_tag,
    input logic                                                         rsp_valid,
    input logic      [           RD_TAG_W-1:0]                          rsp_tag,
    input logic                                                         rsp_last,
    input logic      [         NUM_LAYERS-1:0]                          layer_valid,
    input logic      [         NUM_LAYERS-1:0]                          layer_ready,
    input logic      [         NUM_LAYERS-1:0][   $clog2(FIFO_DEPTH):0] used,
    input logic      [         NUM_LAYERS-1:0][ $clog2(FIFO_DEPTH)-1:0] rd_ptr,
    input logic      [         NUM_LAYERS-1:0]                          ram_we,
    input logic      [ $clog2(FIFO_DEPTH)-1:0]                          wr_addr,
    input logic                                                         issue,
    input logic      [ $clog2(NUM_LAYERS)-1:0]                          choice,
    input logic      [$clog2(MAX_ROW_BEATS):0]                          choice_len,
    input logic      [         NUM_LAYERS-1:0]                          eligible,
    input logic      [         NUM_LAYERS-1:0][$clog2(MAX_ROW_BEATS):0] len
);

  localparam int unsigned PtrW = $clog2(FIFO_DEPTH);
  localparam int unsigned PageBytes = 2 ** AXI_4KB_SHIFT;
  localparam int unsigned CountW = OUT_QX_W + OUT_Y_W;
  localparam int unsigned ReadsMax = 16;
  localparam int unsigned ReadCountW = $clog2(ReadsMax) + 2;
  localparam int unsigned HeldW = PtrW + 2;

`ifndef FORMAL
  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);
`endif

  // ==========================================================================
  // Reads in flight per layer, counted at the client port
  // ==========================================================================
  logic                  req_fire;
  logic [          12:0] page_end;
  logic [ReadCountW-1:0] reads_out[NUM_LAYERS];

  assign req_fire = req_valid && req_ready;
  assign page_end = 13'(req_addr[AXI_4KB_SHIFT-1:0]) + 13'((32'(req_len) + 1) * AXI_BEAT_BYTES);

  always_ff @(posedge clk) begin
    for (int l = 0; l < NUM_LAYERS; l++) begin
      if (!rst_n) begin
        reads_out[l] <= '0;
      end else begin
        reads_out[l] <= reads_out[l] + ReadCountW'(req_fire && req_tag == RD_TAG_W'(l))
            - ReadCountW'(rsp_valid && rsp_last && rsp_tag == RD_TAG_W'(l));
      end
    end
  end

  // The limit is proved at this port, with the read engine free to answer
  // the reads of each tag at any latency and across tags in any order.
`ifdef FORMAL
  for (genvar l = 0; l < NUM_LAYERS; l++) begin : g_limit
    always_comb begin
      if (rst_n) begin
        a_reads_limit : assert (32'(reads_out[l]) <= ReadsMax);
      end
    end
  end
`else
  a_tag_layer :
  assert property (req_valid |-> req_tag < RD_TAG_W'(NUM_LAYERS))
  else $error("layer fetch: tag %0d names no layer", req_tag);

  a_burst_shape :
  assert property (req_valid |-> req_addr[4:0] == '0 && req_len < AXI_LEN_W'(MAX_ROW_BEATS)
                                 && page_end <= 13'(PageBytes))
  else
    $error(
        "layer fetch: read at %h of %0d beats crosses 4 KB or exceeds 16 beats",
        req_addr,
        req_len + 1
    );

  a_rsp_outstanding :
  assert property (rsp_valid |-> rsp_tag < RD_TAG_W'(NUM_LAYERS) && reads_out[rsp_tag[1:0]] != '0)
  else $error("layer fetch: beat for tag %0d with no read in flight", rsp_tag);

  a_request_in_frame :
  assert property ((abort || !run) |-> !req_valid)
  else $error("layer fetch: read requested outside a running frame");

  // The registered layer choice is one clock old when it issues, so its
  // layer must still be eligible with the same burst length.
  a_choice_current :
  assert property (issue |-> eligible[choice] && choice_len == len[choice])
  else $error("layer fetch: issue of layer %0d from a stale choice", choice + 1);

  for (genvar l = 0; l < NUM_LAYERS; l++) begin : g_reads
    a_reads_bound :
    assert property (32'(reads_out[l]) <= ReadsMax)
    else $error("layer fetch: layer %0d has %0d reads in flight", l + 1, reads_out[l]);

    a_flush_idle :
    assert property (flush |-> reads_out[l] == '0)
    else $error("layer fetch: flush with layer %0d reads in flight", l + 1);
  end
`endif

`ifndef FORMAL
  // ==========================================================================
  // FIFO room
  // ==========================================================================
  // held counts the beats granted for a layer less the quads read out of its
  // FIFO, so it covers reads in flight and quads waiting alike. A RAM read
  // moves rd_ptr, and held_now takes it into account in the clock after.
  logic [     HeldW-1:0] held    [NUM_LAYERS];
  logic [     HeldW-1:0] held_now[NUM_LAYERS];
  logic [      PtrW-1:0] rd_ptr_q[NUM_LAYERS];
  logic [NUM_LAYERS-1:0] step;

  always_comb begin
    for (int l = 0; l < NUM_LAYERS; l++) begin
      step[l]     = rd_ptr[l] != rd_ptr_q[l];
      held_now[l] = held[l] - HeldW'(step[l]);
    end
  end

  always_ff @(posedge clk) begin
    for (int l = 0; l < NUM_LAYERS; l++) begin
      if (!rst_n || flush) begin
        held[l]     <= '0;
        rd_ptr_q[l] <= '0;
      end else begin
        logic [HeldW-1:0] granted;
        granted = (req_fire && req_tag == RD_TAG_W'(l)) ? HeldW'(req_len) + 1'b1 : '0;
        held[l]     <= held_now[l] + granted;
        rd_ptr_q[l] <= rd_ptr[l];
      end
    end
  end

  for (genvar l = 0; l < NUM_LAYERS; l++) begin : g_layer
    logic [PtrW:0] offset;

    assign offset = (wr_addr >= rd_ptr[l]) ? {1'b0, wr_addr - rd_ptr[l]}
        : (PtrW + 1)'(FIFO_DEPTH) - {1'b0, rd_ptr[l] - wr_addr};

    a_used_bound :
    assert property (32'(used[l]) <= FIFO_DEPTH)
    else $error("layer fetch: layer %0d FIFO holds %0d of %0d", l + 1, used[l], FIFO_DEPTH);

    a_held_bound :
    assert property (32'(held_now[l]) <= FIFO_DEPTH && held_now[l] <= HeldW'(used[l]))
    else
      $error(
          "layer fetch: layer %0d holds %0d beats, %0d reserved of %0d",
          l + 1,
          held_now[l],
          used[l],
          FIFO_DEPTH
      );

    a_pointer_range :
    assert property (32'(rd_ptr[l]) < FIFO_DEPTH && (!ram_we[l] || 32'(wr_addr) < FIFO_DEPTH))
    else $error("layer fetch: layer %0d FIFO pointer beyond %0d", l + 1, FIFO_DEPTH);

    a_write_reserved :
    assert property (ram_we[l] |-> 32'(offset) < 32'(used[l]))
    else $error("layer fetch: layer %0d write at %0d outside the reserved space", l + 1, wr_addr);
  end

  // ==========================================================================
  // Delivery
  // ==========================================================================
  // Quads delivered in a frame never exceed the rectangle clipped to the
  // active area, and nothing is delivered from an abort to the flush.
  logic [CountW-1:0] limit    [NUM_LAYERS];
  logic [CountW-1:0] delivered[NUM_LAYERS];
  logic              aborted;

  always_ff @(posedge clk) begin
    for (int l = 0; l < NUM_LAYERS; l++) begin
      if (!rst_n) begin
        limit[l]     <= '0;
        delivered[l] <= '0;
      end else if (flush) begin
        logic [OUT_QX_W:0] col_end;
        logic [ OUT_Y_W:0] line_end;
        logic [OUT_QX_W:0] cols;
        logic [ OUT_Y_W:0] lines;
        col_end  = {1'b0, cfg.layer[l].qx0} + {1'b0, cfg.layer[l].qw};
        line_end = {1'b0, cfg.layer[l].y0} + {1'b0, cfg.layer[l].h};
        if (col_end > {1'b0, disp.hact}) col_end = {1'b0, disp.hact};
        if (line_end > {1'b0, disp.vact}) line_end = {1'b0, disp.vact};
        cols  = (col_end > {1'b0, cfg.layer[l].qx0}) ? col_end - {1'b0, cfg.layer[l].qx0} : '0;
        lines = (line_end > {1'b0, cfg.layer[l].y0}) ? line_end - {1'b0, cfg.layer[l].y0} : '0;
        limit[l]     <= cfg.layer[l].en ? CountW'(32'(cols) * 32'(lines)) : '0;
        delivered[l] <= '0;
      end else if (layer_valid[l] && layer_ready[l]) begin
        delivered[l] <= delivered[l] + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      aborted <= 1'b0;
    end else if (abort) begin
      aborted <= 1'b1;
    end
  end

  for (genvar l = 0; l < NUM_LAYERS; l++) begin : g_delivery
    a_inside :
    assert property (layer_valid[l] && layer_ready[l] |-> delivered[l] < limit[l])
    else
      $error(
          "layer fetch: layer %0d delivers quad %0d beyond its %0d quads",
          l + 1,
          delivered[l],
          limit[l]
      );
  end

  a_silent_abort :
  assert property ((abort || aborted) |-> layer_valid == '0 && !req_valid)
  else $error("layer fetch: layer quad or read offered between abort and flush");

  a_no_write_after_abort :
  assert property ((abort || aborted) |-> ram_we == '0)
  else $error("layer fetch: FIFO written between abort and flush");
`endif

endmodule
