// ============================================================================
// pa_layer_fv.sv : formal harness for the layer read limit
// ============================================================================

module pa_layer_fv
  import pa_pkg::*;
(
    input logic                                   clk,
    input logic                                   flush_request,
    input logic                                   abort_request,
    input logic                                   run_stop,
    input logic      [FRAME_NUM_W-1:0]            frame_number,
    input eye_cfg_t                               cfg,
    input disp_cfg_t                              disp,
    input logic                                   req_ready,
    input logic                                   beat_valid,
    input logic      [   RD_TAG_W-1:0]            beat_tag,
    input logic                                   beat_err,
    input logic      [ AXI_DATA_W-1:0]            beat_data,
    input logic      [ NUM_LAYERS-1:0]            layer_ready
);

  localparam int unsigned QueueDepth = 16;
  localparam int unsigned QueuePtrW = $clog2(QueueDepth);
  localparam int unsigned QueueCountW = QueuePtrW + 2;
  localparam int unsigned BeatW = $clog2(MAX_ROW_BEATS);

  // ==========================================================================
  // Reset
  // ==========================================================================
  logic [1:0] boot = '0;
  logic       rst_n;

  always_ff @(posedge clk) begin
    if (boot != 2'd2) begin
      boot <= boot + 1'b1;
    end
  end

  assign rst_n = boot == 2'd2;

  // ==========================================================================
  // Frame sequence
  // ==========================================================================
  // A flush comes only while no layer read is in flight or requested, which
  // holds after an abort and after a frame whose rows are all read. Run
  // rises in the clock after the flush and may fall at any time. An abort is
  // held until the next flush. The configuration is left free in every
  // clock, which covers every register write and shadow swap.
  pa_frame_if frame ();

  logic idle;
  logic flush;
  logic running;
  logic aborting;

  assign flush = rst_n && flush_request && idle && !rd.req_valid;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      running  <= 1'b0;
      aborting <= 1'b0;
    end else if (flush) begin
      running  <= 1'b1;
      aborting <= 1'b0;
    end else begin
      running  <= running && !run_stop;
      aborting <= aborting || abort_request;
    end
  end

  assign frame.flush = flush;
  assign frame.run   = running;
  assign frame.abort = aborting;
  assign frame.frame = frame_number;

  // ==========================================================================
  // Read engine
  // ==========================================================================
  // Each tag keeps its reads in flight in issue order and returns the beats
  // of its oldest read, the last one marked. Beats of different tags
  // interleave in any pattern and any read may take any number of clocks.
  pa_rd_if rd ();

  logic                                          req_fire;
  logic [NUM_LAYERS-1:0][     QueueCountW-1:0] open_reads;
  logic [NUM_LAYERS-1:0][       QueuePtrW-1:0] oldest;
  logic [NUM_LAYERS-1:0][           BeatW-1:0] beat_index;
  logic [NUM_LAYERS-1:0][QueueDepth-1:0][BeatW-1:0] read_beats;
  logic [NUM_LAYERS-1:0]                         tag_open;
  logic                                          beat;
  logic                                          beat_last;

  assign req_fire = rd.req_valid && rd.req_ready;

  always_comb begin
    for (int l = 0; l < NUM_LAYERS; l++) begin
      tag_open[l] = open_reads[l] != '0;
    end
  end

  assign idle      = tag_open == '0;
  assign beat      = rst_n && beat_valid && beat_tag < RD_TAG_W'(NUM_LAYERS) && tag_open[beat_tag];
  assign beat_last = beat_index[beat_tag] == read_beats[beat_tag][oldest[beat_tag]];

  always_ff @(posedge clk) begin
    for (int l = 0; l < NUM_LAYERS; l++) begin
      logic push;
      logic pop;
      push = req_fire && rd.req_tag == RD_TAG_W'(l);
      pop  = beat && beat_last && beat_tag == RD_TAG_W'(l);
      if (!rst_n) begin
        open_reads[l] <= '0;
        oldest[l]     <= '0;
        beat_index[l] <= '0;
      end else begin
        open_reads[l] <= open_reads[l] + QueueCountW'(push) - QueueCountW'(pop);
        if (push) begin
          read_beats[l][QueuePtrW'(oldest[l] + QueuePtrW'(open_reads[l]))] <= BeatW'(rd.req_len);
        end
        if (pop) begin
          oldest[l]     <= oldest[l] + 1'b1;
          beat_index[l] <= '0;
        end else if (beat && beat_tag == RD_TAG_W'(l)) begin
          beat_index[l] <= beat_index[l] + 1'b1;
        end
      end
    end
  end

  assign rd.req_ready = rst_n && req_ready;
  assign rd.rsp_valid = beat;
  assign rd.rsp_tag   = beat_tag;
  assign rd.rsp_data  = beat_data;
  assign rd.rsp_last  = beat && beat_last;
  assign rd.rsp_err   = beat_err;

  // ==========================================================================
  // Unit
  // ==========================================================================
  pa_layer_if layers ();

  logic err_evt;

  assign layers.ready = layer_ready;

  pa_layer_fetch u_fetch (
      .clk    (clk),
      .rst_n  (rst_n),
      .frame  (frame),
      .cfg    (cfg),
      .disp   (disp),
      .rd     (rd),
      .layers (layers),
      .err_evt(err_evt)
  );

  // ==========================================================================
  // Property
  // ==========================================================================
  localparam int unsigned FifoDepth = LAYER_FIFO_QUADS;

  pa_layer_fetch_chk #(
      .FIFO_DEPTH(FifoDepth)
  ) u_chk (
      .clk        (clk),
      .rst_n      (rst_n),
      .flush      (frame.flush),
      .run        (frame.run),
      .abort      (frame.abort),
      .cfg        (cfg),
      .disp       (disp),
      .req_valid  (rd.req_valid),
      .req_ready  (rd.req_ready),
      .req_addr   (rd.req_addr),
      .req_len    (rd.req_len),
      .req_tag    (rd.req_tag),
      .rsp_valid  (rd.rsp_valid),
      .rsp_tag    (rd.rsp_tag),
      .rsp_last   (rd.rsp_last),
      .layer_valid(layers.valid),
      .layer_ready(layers.ready),
      .used       ({u_fetch.used[2], u_fetch.used[1], u_fetch.used[0]}),
      .rd_ptr     ({u_fetch.g_layer[2].rd_ptr, u_fetch.g_layer[1].rd_ptr, u_fetch.g_layer[0].rd_ptr}),
      .ram_we     ({u_fetch.g_layer[2].ram_we, u_fetch.g_layer[1].ram_we, u_fetch.g_layer[0].ram_we}),
      .wr_addr    (u_fetch.wr_addr),
      .issue      (u_fetch.issue),
      .choice     (u_fetch.choice),
      .choice_len (u_fetch.choice_len),
      .eligible   (u_fetch.eligible),
      .len        ({u_fetch.len[2], u_fetch.len[1], u_fetch.len[0]})
  );

  // ==========================================================================
  // Invariants
  // ==========================================================================
  // The unit counts a read from the clock in which it registers the
  // request, so a request that waits for the engine is counted there only.
  // A request withdrawn when run falls or at an abort stays counted, and so
  // do the reads whose beats are dropped after an abort, until the flush.
  // A registered layer choice that issues never names a layer at the limit.
  logic [NUM_LAYERS-1:0] request;

  always_comb begin
    for (int l = 0; l < NUM_LAYERS; l++) begin
      request[l] = u_fetch.req_valid_q && u_fetch.req_tag_q == RD_TAG_W'(l);
    end
  end

  for (genvar l = 0; l < NUM_LAYERS; l++) begin : g_invariants
    always_comb begin
      if (rst_n) begin
        a_open_reads : assert (QueueCountW'(u_chk.reads_out[l]) == open_reads[l]);
        a_unit_reads :
        assert (QueueCountW'(u_fetch.reads_out[l]) >= open_reads[l] + QueueCountW'(request[l]));
        a_unit_limit : assert (u_fetch.reads_out[l] <= 5'(16));
        a_choice_room : assert (!u_fetch.issue || u_fetch.choice != 2'(l)
            || u_fetch.reads_out[l] < 5'(16));
        a_unit_ring :
        assert (u_fetch.read_tail[l] == QueuePtrW'(u_fetch.read_head[l] + u_fetch.reads_out[l]));
      end
    end
  end

  // ==========================================================================
  // Reach
  // ==========================================================================
  always_comb begin
    if (rst_n) begin
      c_limit : cover (open_reads[0] == QueueCountW'(16));
    end
  end

endmodule
