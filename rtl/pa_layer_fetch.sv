// ============================================================================
// pa_layer_fetch.sv : layer row reads into per-layer FIFOs
// ============================================================================

module pa_layer_fetch
  import pa_pkg::*;
(
    input  logic            clk,
    input  logic            rst_n,
           pa_frame_if.unit frame,
    input  eye_cfg_t        cfg,
    input  disp_cfg_t       disp,
           pa_rd_if.client  rd,
           pa_layer_if.src  layers,
    output logic            err_evt
);

  // ==========================================================================
  // Sizes
  // ==========================================================================
  // Rows are held and judged for errors in units (pieces) of up to 256
  // quads. A unit is passed on only once its last read has returned, so a
  // FIFO holds one whole unit and the first half of the next.
  localparam int unsigned FifoDepth = LAYER_FIFO_QUADS;
  localparam int unsigned PtrW = $clog2(FifoDepth);
  localparam int unsigned UsedW = PtrW + 1;
  localparam logic [PtrW-1:0] LastPtr = PtrW'(FifoDepth - 1);
  localparam int unsigned UnitQuads = 256;
  localparam int unsigned UnitLenW = $clog2(UnitQuads) + 1;
  localparam int unsigned UnitWindow = 16;
  localparam int unsigned SlotW = $clog2(UnitWindow);
  localparam int unsigned UnitW = 14;
  localparam int unsigned ReadsMax = 16;
  localparam int unsigned ReadW = $clog2(ReadsMax);
  localparam int unsigned ReadCountW = ReadW + 1;
  localparam int unsigned BeatW = $clog2(MAX_ROW_BEATS) + 1;
  localparam int unsigned BeatShift = $clog2(AXI_BEAT_BYTES);
  localparam int unsigned PageBeatW = AXI_4KB_SHIFT - BeatShift + 1;
  localparam int unsigned PageBeats = 2 ** (AXI_4KB_SHIFT - BeatShift);
  localparam int unsigned LayerW = $clog2(NUM_LAYERS);
  localparam int unsigned OutDepth = 3;
  localparam int unsigned OutCountW = $clog2(OutDepth + 1);
  localparam int unsigned QuadBits = QUAD_PIX * $bits(rgba_t);

  typedef logic [QUAD_PIX-1:0][$bits(rgba_t)-1:0] quad_bits_t;

  typedef struct packed {
    logic       err;
    quad_bits_t pix;
  } out_entry_t;

  // ==========================================================================
  // Rectangle clipped to the active area
  // ==========================================================================
  logic [NUM_LAYERS-1:0] clip_act;
  logic [  OUT_QX_W-1:0] clip_width[NUM_LAYERS];
  logic [   OUT_Y_W-1:0] clip_rows [NUM_LAYERS];

  always_comb begin
    for (int l = 0; l < NUM_LAYERS; l++) begin
      logic [OUT_QX_W:0] qx_end;
      logic [OUT_QX_W:0] col_end;
      logic [ OUT_Y_W:0] y_end;
      logic [ OUT_Y_W:0] line_end;
      qx_end = {1'b0, cfg.layer[l].qx0} + {1'b0, cfg.layer[l].qw};
      col_end = (qx_end < {1'b0, disp.hact}) ? qx_end : {1'b0, disp.hact};
      y_end = {1'b0, cfg.layer[l].y0} + {1'b0, cfg.layer[l].h};
      line_end = (y_end < {1'b0, disp.vact}) ? y_end : {1'b0, disp.vact};
      clip_width[l] = (col_end > {1'b0, cfg.layer[l].qx0})
          ? OUT_QX_W'(col_end - {1'b0, cfg.layer[l].qx0}) : '0;
      clip_rows[l] = (line_end > {1'b0, cfg.layer[l].y0})
          ? OUT_Y_W'(line_end - {1'b0, cfg.layer[l].y0}) : '0;
      clip_act[l] = cfg.layer[l].en && (clip_width[l] != '0) && (clip_rows[l] != '0);
    end
  end

  function automatic logic [UnitLenW-1:0] unit_len(input logic [OUT_QX_W-1:0] quads);
    return (32'(quads) > UnitQuads) ? UnitLenW'(UnitQuads) : UnitLenW'(quads);
  endfunction

  // ==========================================================================
  // Request state per layer
  // ==========================================================================
  logic [    NUM_LAYERS-1:0] req_act;
  logic [      OUT_QX_W-1:0] width    [NUM_LAYERS];
  logic [       OUT_Y_W-1:0] rows_left[NUM_LAYERS];
  logic [      OUT_QX_W-1:0] row_left [NUM_LAYERS];
  logic [      UnitLenW-1:0] unit_left[NUM_LAYERS];
  logic [    AXI_ADDR_W-1:0] req_addr [NUM_LAYERS];
  logic [    AXI_ADDR_W-1:0] row_addr [NUM_LAYERS];
  logic [LAYER_STRIDE_W-1:0] stride   [NUM_LAYERS];
  logic [       OUT_Y_W-1:0] req_line [NUM_LAYERS];
  logic [         UnitW-1:0] req_unit [NUM_LAYERS];
  logic [         UsedW-1:0] used     [NUM_LAYERS];

  // Units fully returned and units passed on, kept by the FIFO side
  logic [         UnitW-1:0] done_unit[NUM_LAYERS];
  logic [         UnitW-1:0] rd_unit  [NUM_LAYERS];
  logic [    NUM_LAYERS-1:0] rd_issue;

  // Reads in flight, oldest first
  logic [      ReadsMax-1:0] read_end [NUM_LAYERS];
  logic [         ReadW-1:0] read_head[NUM_LAYERS];
  logic [         ReadW-1:0] read_tail[NUM_LAYERS];
  logic [    ReadCountW-1:0] reads_out[NUM_LAYERS];

  // ==========================================================================
  // Burst choice
  // ==========================================================================
  // A read stops at 16 beats, at the end of its unit and at a 4 KB boundary.
  logic [         BeatW-1:0] len      [NUM_LAYERS];
  logic [    NUM_LAYERS-1:0] eligible;

  always_comb begin
    for (int l = 0; l < NUM_LAYERS; l++) begin
      logic [PageBeatW-1:0] page_left;
      logic [ UnitLenW-1:0] beats;
      page_left = PageBeatW'(PageBeats) - {1'b0, req_addr[l][AXI_4KB_SHIFT-1:BeatShift]};
      beats = (unit_left[l] < UnitLenW'(MAX_ROW_BEATS)) ? unit_left[l] : UnitLenW'(MAX_ROW_BEATS);
      if (32'(page_left) < 32'(beats)) begin
        beats = UnitLenW'(page_left);
      end
      len[l] = BeatW'(beats);
      eligible[l] = req_act[l]
          && ((32'(used[l]) + 32'(len[l])) <= FifoDepth)
          && ((req_unit[l] - rd_unit[l]) < UnitW'(UnitWindow))
          && (reads_out[l] < ReadCountW'(ReadsMax));
    end
  end

  // ==========================================================================
  // Layer selection
  // ==========================================================================
  // The layer whose next read is for the earliest line goes first, and the
  // lower layer on a tie. The choice is registered, so it is one clock old
  // when it issues. That is safe because only an issue makes a layer less
  // eligible, and the clock after an issue is blocked by the request
  // register, so the choice in use then is never one made before the issue.
  logic [NUM_LAYERS-1:0] pick;
  logic                  choice_valid;
  logic [    LayerW-1:0] choice;
  logic [     BeatW-1:0] choice_len;
  logic                  req_valid_q;
  logic                  issue;

  always_comb begin
    for (int l = 0; l < NUM_LAYERS; l++) begin
      pick[l] = eligible[l];
      for (int m = 0; m < NUM_LAYERS; m++) begin
        if (m != l && eligible[m]) begin
          if (m < l) begin
            pick[l] = pick[l] && (req_line[l] < req_line[m]);
          end else begin
            pick[l] = pick[l] && (req_line[l] <= req_line[m]);
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || frame.flush || issue) begin
      choice_valid <= 1'b0;
    end else begin
      choice_valid <= pick != '0;
    end
  end

  always_ff @(posedge clk) begin
    choice     <= '0;
    choice_len <= len[0];
    for (int l = 0; l < NUM_LAYERS; l++) begin
      if (pick[l]) begin
        choice     <= LayerW'(l);
        choice_len <= len[l];
      end
    end
  end

  assign issue = frame.run && !frame.abort && !req_valid_q && choice_valid;

  // ==========================================================================
  // Request register
  // ==========================================================================
  logic [AXI_ADDR_W-1:0] req_addr_q;
  logic [ AXI_LEN_W-1:0] req_len_q;
  logic [  RD_TAG_W-1:0] req_tag_q;

  always_ff @(posedge clk) begin
    if (!rst_n || frame.flush || frame.abort || !frame.run) begin
      req_valid_q <= 1'b0;
    end else if (issue) begin
      req_valid_q <= 1'b1;
    end else if (rd.req_ready) begin
      req_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (issue) begin
      req_addr_q <= req_addr[choice];
      req_len_q  <= AXI_LEN_W'(choice_len - 1'b1);
      req_tag_q  <= RD_TAG_W'(choice);
    end
  end

  // A request still waiting at an abort or at the end of the frame is
  // withdrawn, because the frame controller flushes once no read is in
  // flight and must not see a read granted after that.
  assign rd.req_valid = req_valid_q && frame.run && !frame.abort;
  assign rd.req_addr  = req_addr_q;
  assign rd.req_len   = req_len_q;
  assign rd.req_tag   = req_tag_q;

  // ==========================================================================
  // Request walk
  // ==========================================================================
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int l = 0; l < NUM_LAYERS; l++) begin
        req_act[l]   <= 1'b0;
        width[l]     <= '0;
        rows_left[l] <= '0;
        row_left[l]  <= '0;
        unit_left[l] <= '0;
        req_line[l]  <= '0;
        req_unit[l]  <= '0;
        used[l]      <= '0;
      end
    end else if (frame.flush) begin
      for (int l = 0; l < NUM_LAYERS; l++) begin
        req_act[l]   <= clip_act[l];
        width[l]     <= clip_width[l];
        rows_left[l] <= clip_rows[l];
        row_left[l]  <= clip_width[l];
        unit_left[l] <= unit_len(clip_width[l]);
        req_line[l]  <= cfg.layer[l].y0;
        req_unit[l]  <= '0;
        used[l]      <= '0;
      end
    end else begin
      for (int l = 0; l < NUM_LAYERS; l++) begin
        logic             take;
        logic [UsedW-1:0] reserve;
        take    = issue && (choice == LayerW'(l));
        reserve = take ? UsedW'(choice_len) : '0;
        used[l] <= used[l] + reserve - UsedW'(rd_issue[l]);
        if (take) begin
          if (UnitLenW'(choice_len) == unit_left[l]) begin
            req_unit[l] <= req_unit[l] + 1'b1;
            if (OUT_QX_W'(choice_len) == row_left[l]) begin
              rows_left[l] <= rows_left[l] - 1'b1;
              req_act[l]   <= rows_left[l] != OUT_Y_W'(1);
              req_line[l]  <= req_line[l] + 1'b1;
              row_left[l]  <= width[l];
              unit_left[l] <= unit_len(width[l]);
            end else begin
              row_left[l]  <= row_left[l] - OUT_QX_W'(choice_len);
              unit_left[l] <= unit_len(row_left[l] - OUT_QX_W'(choice_len));
            end
          end else begin
            row_left[l]  <= row_left[l] - OUT_QX_W'(choice_len);
            unit_left[l] <= unit_left[l] - UnitLenW'(choice_len);
          end
        end
      end
    end
  end

  // Addresses carry no reset, since the flush loads them before any use
  always_ff @(posedge clk) begin
    for (int l = 0; l < NUM_LAYERS; l++) begin
      if (frame.flush) begin
        req_addr[l] <= cfg.layer[l].base;
        row_addr[l] <= cfg.layer[l].base;
        stride[l]   <= cfg.layer[l].stride;
      end else if (issue && (choice == LayerW'(l))) begin
        if ((UnitLenW'(choice_len) == unit_left[l]) && (OUT_QX_W'(choice_len) == row_left[l])) begin
          row_addr[l] <= row_addr[l] + AXI_ADDR_W'(stride[l]);
          req_addr[l] <= row_addr[l] + AXI_ADDR_W'(stride[l]);
        end else begin
          req_addr[l] <= req_addr[l] + (AXI_ADDR_W'(choice_len) << BeatShift);
        end
      end
    end
  end

  // ==========================================================================
  // Reads in flight
  // ==========================================================================
  // Every read of a layer uses the layer's own ID, so its beats return in
  // issue order and always belong to the oldest read in flight. Each entry
  // records whether its read is the last of a unit.
  logic                  rsp_take;
  logic [NUM_LAYERS-1:0] rsp_hit;
  logic [      PtrW-1:0] beat_ptr [NUM_LAYERS];

  always_comb begin
    for (int l = 0; l < NUM_LAYERS; l++) begin
      rsp_hit[l] = rd.rsp_tag == RD_TAG_W'(l);
    end
  end

  // Beats that return after an abort are dropped
  assign rsp_take = rd.rsp_valid && !frame.abort && (rsp_hit != '0);

  always_ff @(posedge clk) begin
    for (int l = 0; l < NUM_LAYERS; l++) begin
      if (!rst_n || frame.flush) begin
        read_head[l] <= '0;
        read_tail[l] <= '0;
        reads_out[l] <= '0;
      end else begin
        logic push;
        logic pop;
        push = issue && (choice == LayerW'(l));
        pop  = rsp_take && rsp_hit[l] && rd.rsp_last;
        if (push) begin
          read_tail[l] <= read_tail[l] + 1'b1;
        end
        if (pop) begin
          read_head[l] <= read_head[l] + 1'b1;
        end
        reads_out[l] <= reads_out[l] + ReadCountW'(push) - ReadCountW'(pop);
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int l = 0; l < NUM_LAYERS; l++) begin
      if (issue && (choice == LayerW'(l))) begin
        read_end[l][read_tail[l]] <= UnitLenW'(choice_len) == unit_left[l];
      end
    end
  end

  // FIFO addresses were reserved in issue order, so the beats of a layer
  // fill its FIFO in order
  always_ff @(posedge clk) begin
    for (int l = 0; l < NUM_LAYERS; l++) begin
      if (!rst_n || frame.flush) begin
        beat_ptr[l] <= '0;
      end else if (rsp_take && rsp_hit[l]) begin
        if (beat_ptr[l] == LastPtr) begin
          beat_ptr[l] <= '0;
        end else begin
          beat_ptr[l] <= beat_ptr[l] + 1'b1;
        end
      end
    end
  end

  // ==========================================================================
  // Beat capture
  // ==========================================================================
  logic                        wr_valid;
  logic       [    LayerW-1:0] wr_layer;
  logic       [      PtrW-1:0] wr_addr;
  quad_bits_t                  wr_data;
  logic                        wr_err;
  logic                        wr_last;
  logic                        wr_unit_end;
  logic       [NUM_LAYERS-1:0] read_err;

  always_ff @(posedge clk) begin
    if (!rst_n || frame.flush) begin
      wr_valid <= 1'b0;
    end else begin
      wr_valid <= rsp_take;
    end
  end

  always_ff @(posedge clk) begin
    if (rsp_take) begin
      wr_layer    <= '0;
      wr_addr     <= '0;
      wr_unit_end <= 1'b0;
      for (int l = 0; l < NUM_LAYERS; l++) begin
        if (rsp_hit[l]) begin
          wr_layer    <= LayerW'(l);
          wr_addr     <= beat_ptr[l];
          wr_unit_end <= rd.rsp_last && read_end[l][read_head[l]];
        end
      end
      for (int k = 0; k < QUAD_PIX; k++) begin
        rgba_t pixel;
        pixel.r = rd.rsp_data[k*LAYER_PIX_BITS+0+:CH_W];
        pixel.g = rd.rsp_data[k*LAYER_PIX_BITS+16+:CH_W];
        pixel.b = rd.rsp_data[k*LAYER_PIX_BITS+32+:CH_W];
        pixel.a = rd.rsp_data[k*LAYER_PIX_BITS+48+:CH_W];
        wr_data[k] <= pixel;
      end
      wr_err  <= rd.rsp_err;
      wr_last <= rd.rsp_last;
    end
  end

  // A read counts once as failed, at its last beat
  logic read_failed;

  assign read_failed = wr_err || read_err[wr_layer];

  always_ff @(posedge clk) begin
    for (int l = 0; l < NUM_LAYERS; l++) begin
      if (!rst_n || frame.flush) begin
        read_err[l] <= 1'b0;
      end else if (wr_valid && !frame.abort && (wr_layer == LayerW'(l))) begin
        read_err[l] <= !wr_last && (read_err[l] || wr_err);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      err_evt <= 1'b0;
    end else begin
      err_evt <= wr_valid && wr_last && !frame.abort && !frame.flush && read_failed;
    end
  end

  // ==========================================================================
  // Per-layer FIFO and delivery
  // ==========================================================================
  for (genvar l = 0; l < NUM_LAYERS; l++) begin : g_layer
    logic       [      PtrW-1:0] rd_ptr;
    logic       [  OUT_QX_W-1:0] rd_col;
    logic       [UnitWindow-1:0] unit_err;
    logic       [     SlotW-1:0] rd_slot;
    logic       [     SlotW-1:0] done_slot;
    logic                        unit_end;
    logic                        row_end;
    logic                        ram_we;
    quad_bits_t                  ram_rdata;
    logic                        pending;
    logic                        pending_err;
    logic       [ OutCountW-1:0] out_count;
    out_entry_t                  out_entry;
    logic                        out_valid;

    assign ram_we = wr_valid && !frame.abort && (wr_layer == LayerW'(l));
    assign rd_slot = rd_unit[l][SlotW-1:0];
    assign done_slot = done_unit[l][SlotW-1:0];

    // A unit is read once its last read has returned
    assign rd_issue[l] = (rd_unit[l] != done_unit[l]) && !frame.abort
        && ((32'(out_count) + 32'(pending)) < OutDepth);
    assign row_end = rd_col == width[l] - 1'b1;
    assign unit_end = row_end || (rd_col[$clog2(UnitQuads)-1:0] == '1);

    always_ff @(posedge clk) begin
      if (!rst_n || frame.flush) begin
        done_unit[l] <= '0;
      end else if (ram_we && wr_unit_end) begin
        done_unit[l] <= done_unit[l] + 1'b1;
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_n || frame.flush) begin
        rd_ptr     <= '0;
        rd_col     <= '0;
        rd_unit[l] <= '0;
      end else if (rd_issue[l]) begin
        rd_ptr <= (rd_ptr == LastPtr) ? '0 : rd_ptr + 1'b1;
        rd_col <= row_end ? '0 : rd_col + 1'b1;
        if (unit_end) begin
          rd_unit[l] <= rd_unit[l] + 1'b1;
        end
      end
    end

    // Unit error flags, indexed by unit number modulo the window. The unit
    // being written and the unit being read never share a slot, because a
    // layer is fewer than 16 units ahead.
    always_ff @(posedge clk) begin
      if (!rst_n || frame.flush) begin
        unit_err <= '0;
      end else begin
        for (int s = 0; s < UnitWindow; s++) begin
          if (ram_we && wr_err && (done_slot == SlotW'(s))) begin
            unit_err[s] <= 1'b1;
          end else if (rd_issue[l] && unit_end && (rd_slot == SlotW'(s))) begin
            unit_err[s] <= 1'b0;
          end
        end
      end
    end

    // FIFO storage
    pa_ram_1r1w #(
        .DEPTH(FifoDepth),
        .WIDTH(QuadBits)
    ) u_ram (
        .clk  (clk),
        .we   (ram_we),
        .waddr(wr_addr),
        .wdata(wr_data),
        .re   (rd_issue[l]),
        .raddr(rd_ptr),
        .rdata(ram_rdata)
    );

    always_ff @(posedge clk) begin
      if (!rst_n || frame.flush || frame.abort) begin
        pending <= 1'b0;
      end else begin
        pending <= rd_issue[l];
      end
    end

    always_ff @(posedge clk) begin
      if (rd_issue[l]) begin
        pending_err <= unit_err[rd_slot];
      end
    end

    // Output buffer, which covers the read latency of the RAM. A read issues
    // only while the buffer count and the read in flight leave room, so
    // in_ready is not needed.
    // verilator lint_off PINCONNECTEMPTY
    pa_fifo #(
        .DEPTH(OutDepth),
        .WIDTH($bits(out_entry_t))
    ) u_out (
        .clk      (clk),
        .rst_n    (rst_n),
        .flush    (frame.flush || frame.abort),
        .in_valid (pending),
        .in_ready (),
        .in_data  ({pending_err, ram_rdata}),
        .out_valid(out_valid),
        .out_ready(layers.ready[l]),
        .out_data (out_entry),
        .count    (out_count)
    );
    // verilator lint_on PINCONNECTEMPTY

    assign layers.valid[l] = out_valid && !frame.abort;
    assign layers.data[l]  = out_entry.pix;
    assign layers.err[l]   = out_entry.err;
  end

  // verilator lint_off UNUSEDSIGNAL
  // Only the layer fields of the active set are read here, and the frame
  // number does not travel with layer quads.
  logic unused_inputs;
  assign unused_inputs = ^{cfg, disp, frame.frame};
  // verilator lint_on UNUSEDSIGNAL

endmodule
