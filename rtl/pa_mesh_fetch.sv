// ============================================================================
// pa_mesh_fetch.sv : mesh row fetch and row buffer
// ============================================================================

// Only mesh_en and mesh_base of cfg are used, and disp not at all.
// verilator lint_off UNUSEDSIGNAL
module pa_mesh_fetch
  import pa_pkg::*;
(
    input  logic             clk,
    input  logic             rst_n,
           pa_frame_if.unit  frame,
    input  eye_cfg_t         cfg,
    input  disp_cfg_t        disp,
           pa_rd_if.client   rd,
           pa_mesh_if.buffer mesh,
    output logic             mesh_err_evt,
    output logic             cnt_mesh_beat
);
  // verilator lint_on UNUSEDSIGNAL

  localparam int unsigned WordW = 32;
  localparam int unsigned BeatWords = AXI_DATA_W / WordW;
  localparam int unsigned VertWords = MESH_VERT_W / WordW;
  localparam int unsigned RowWords = MESH_ROW_BYTES / (WordW / 8);
  localparam int unsigned WindowWords = 2 * BeatWords;
  localparam int unsigned SkipW = $clog2(BeatWords);
  localparam int unsigned SpanW = $clog2(RowWords + 2 * BeatWords);
  localparam int unsigned RowBeatsW = $clog2(RowWords / BeatWords + 3);
  localparam int unsigned CountW = $clog2(WindowWords + 1);
  localparam int unsigned BeatAddrW = AXI_ADDR_W - $clog2(AXI_BEAT_BYTES);
  localparam int unsigned PageBeatW = AXI_4KB_SHIFT - $clog2(AXI_BEAT_BYTES);
  localparam int unsigned BurstW = $clog2(MAX_ROW_BEATS + 1);
  localparam int unsigned RingDepth = 2 * MAX_ROW_BEATS;
  localparam int unsigned RingAddrW = $clog2(RingDepth);
  localparam int unsigned RingPtrW = RingAddrW + 1;
  localparam int unsigned SlotW = 2;
  localparam int unsigned RowSlots = 2 ** SlotW;

  localparam logic [MESH_IDX_W-1:0] LastRow = MESH_IDX_W'(MESH_VERTS - 1);
  localparam logic [MESH_IDX_W-1:0] LastCol = MESH_IDX_W'(MESH_VERTS - 1);

  typedef logic [SkipW-1:0] skip_t;
  typedef logic [SpanW-1:0] span_t;
  typedef logic [RowBeatsW-1:0] row_beats_t;
  typedef logic [BeatAddrW-1:0] beat_addr_t;
  typedef logic [BurstW-1:0] burst_t;
  typedef logic [RingPtrW-1:0] ring_ptr_t;
  typedef logic [CountW-1:0] count_t;

  // A row that starts skip words into its first beat ends span words after
  // the start of that beat.
  function automatic span_t row_span(input skip_t skip);
    return SpanW'(skip) + SpanW'(RowWords);
  endfunction

  function automatic row_beats_t row_beats(input skip_t skip);
    return RowBeatsW'((row_span(skip) + SpanW'(BeatWords - 1)) >> SkipW);
  endfunction

  // ==========================================================================
  // Frame setup
  // ==========================================================================
  logic       mesh_on;
  beat_addr_t base_beat;
  logic       live;

  assign base_beat = cfg.mesh_base[AXI_ADDR_W-1-:BeatAddrW];
  assign live      = !frame.abort;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mesh_on <= 1'b0;
    end else if (frame.flush) begin
      mesh_on <= cfg.mesh_en;
    end
  end

  // ==========================================================================
  // Request sequencer
  // ==========================================================================
  // Every vertex row is read on its own, so the beat that two rows share is
  // read twice. A read error then marks only the row whose read it was.
  logic                        fetch_active;
  logic       [MESH_IDX_W-1:0] fetch_row;
  skip_t                       fetch_skip;
  beat_addr_t                  fetch_row_beat;
  beat_addr_t                  fetch_beat;
  row_beats_t                  fetch_left;
  span_t                       fetch_span;
  logic       [   PageBeatW:0] page_left;
  burst_t                      burst;
  logic       [  MESH_IDS-1:0] tag_busy;
  logic                        tag_sel;
  logic                        tag_waiting;
  logic                        tag_kept;
  ring_ptr_t                   alloc_ptr;
  ring_ptr_t                   read_ptr;
  ring_ptr_t                   ring_used;
  logic                        ring_room;
  logic                        req_fire;
  logic                        row_issued;

  // Burst length and ring space
  assign page_left = (PageBeatW + 1)'(2 ** PageBeatW) - (PageBeatW + 1)'(fetch_beat[PageBeatW-1:0]);
  assign fetch_span = row_span(fetch_skip);
  assign ring_used = alloc_ptr - read_ptr;
  // A waiting request keeps its tag, although the other tag may free up
  // while it waits for its grant.
  assign tag_sel = tag_waiting ? tag_kept : tag_busy[0];

  always_ff @(posedge clk) begin
    if (!rst_n || frame.flush) begin
      tag_waiting <= 1'b0;
      tag_kept    <= 1'b0;
    end else begin
      tag_waiting <= rd.req_valid && !rd.req_ready;
      tag_kept    <= tag_sel;
    end
  end

  always_comb begin
    burst = (fetch_left > RowBeatsW'(MAX_ROW_BEATS)) ? burst_t'(MAX_ROW_BEATS) : burst_t'(fetch_left);
    if ((PageBeatW + 1)'(burst) > page_left) begin
      burst = burst_t'(page_left);
    end
  end

  assign ring_room    = (32'(ring_used) + 32'(burst)) <= RingDepth;
  assign rd.req_valid = fetch_active && frame.run && live && !(&tag_busy) && ring_room;
  assign rd.req_addr  = {fetch_beat, {(AXI_ADDR_W - BeatAddrW) {1'b0}}};
  assign rd.req_len   = AXI_LEN_W'(burst - 1'b1);
  assign rd.req_tag   = RD_TAG_W'(tag_sel);
  assign req_fire     = rd.req_valid && rd.req_ready;
  assign row_issued   = (RowBeatsW'(burst) == fetch_left);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fetch_active   <= 1'b0;
      fetch_row      <= '0;
      fetch_skip     <= '0;
      fetch_row_beat <= '0;
      fetch_beat     <= '0;
      fetch_left     <= '0;
    end else if (frame.flush) begin
      fetch_active   <= cfg.mesh_en;
      fetch_row      <= '0;
      fetch_skip     <= '0;
      fetch_row_beat <= base_beat;
      fetch_beat     <= base_beat;
      fetch_left     <= row_beats('0);
    end else if (req_fire) begin
      if (row_issued) begin
        fetch_active   <= fetch_row != LastRow;
        fetch_row      <= fetch_row + 1'b1;
        fetch_skip     <= fetch_span[SkipW-1:0];
        fetch_row_beat <= fetch_row_beat + BeatAddrW'(fetch_span[SpanW-1:SkipW]);
        fetch_beat     <= fetch_row_beat + BeatAddrW'(fetch_span[SpanW-1:SkipW]);
        fetch_left     <= row_beats(fetch_span[SkipW-1:0]);
      end else begin
        fetch_beat <= fetch_beat + BeatAddrW'(burst);
        fetch_left <= fetch_left - RowBeatsW'(burst);
      end
    end
  end

  // ==========================================================================
  // Tags and beat ring
  // ==========================================================================
  // Each read owns a run of ring entries from its request onward, and its
  // beats arrive in order, so a per-tag pointer places every beat.
  ring_ptr_t [  MESH_IDS-1:0] tag_ptr;
  // Mesh tags are 0 and 1, so only bit 0 is decoded.
  // verilator lint_off UNUSEDSIGNAL
  logic      [  RD_TAG_W-1:0] rsp_tag;
  // verilator lint_on UNUSEDSIGNAL
  logic                       rsp_index;
  logic                       beat_write;
  logic      [ RingDepth-1:0] ring_landed;
  logic      [ RingDepth-1:0] ring_err;
  logic                       ring_read;
  logic      [AXI_DATA_W-1:0] ring_rdata;

  assign rsp_index  = rd.rsp_tag[0];
  assign rsp_tag    = rd.rsp_tag;
  assign beat_write = rd.rsp_valid && live;

  always_ff @(posedge clk) begin
    if (!rst_n || frame.flush) begin
      tag_busy  <= '0;
      alloc_ptr <= '0;
      for (int t = 0; t < MESH_IDS; t++) begin
        tag_ptr[t] <= '0;
      end
    end else begin
      if (req_fire) begin
        tag_busy[tag_sel] <= 1'b1;
        tag_ptr[tag_sel]  <= alloc_ptr;
        alloc_ptr         <= alloc_ptr + RingPtrW'(burst);
      end
      if (beat_write) begin
        tag_ptr[rsp_index] <= tag_ptr[rsp_index] + 1'b1;
        if (rd.rsp_last) begin
          tag_busy[rsp_index] <= 1'b0;
        end
      end
    end
  end

  pa_ram_1r1w #(
      .DEPTH(RingDepth),
      .WIDTH(AXI_DATA_W)
  ) u_ring (
      .clk  (clk),
      .we   (beat_write),
      .waddr(tag_ptr[rsp_index][RingAddrW-1:0]),
      .wdata(rd.rsp_data),
      .re   (ring_read),
      .raddr(read_ptr[RingAddrW-1:0]),
      .rdata(ring_rdata)
  );

  always_ff @(posedge clk) begin
    if (!rst_n || frame.flush) begin
      ring_landed <= '0;
      ring_err    <= '0;
    end else begin
      if (beat_write) begin
        ring_landed[tag_ptr[rsp_index][RingAddrW-1:0]] <= 1'b1;
        ring_err[tag_ptr[rsp_index][RingAddrW-1:0]]    <= rd.rsp_err;
      end
      if (ring_read) begin
        ring_landed[read_ptr[RingAddrW-1:0]] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cnt_mesh_beat <= 1'b0;
    end else begin
      cnt_mesh_beat <= rd.rsp_valid;
    end
  end

  // ==========================================================================
  // Vertex extraction
  // ==========================================================================
  logic                                    extract_active;
  logic       [ MESH_IDX_W-1:0]            extract_row;
  logic       [ MESH_IDX_W-1:0]            extract_col;
  skip_t                                   extract_skip;
  row_beats_t                              extract_beats;
  row_beats_t                              extract_pulled;
  skip_t                                   extract_next_skip;
  logic                                    row_err;
  logic                                    read_pending;
  logic                                    read_first;
  logic                                    read_err;
  logic       [WindowWords-1:0][WordW-1:0] window;
  count_t                                  window_count;
  count_t                                  keep_count;
  count_t                                  append_count;
  skip_t                                   append_lead;
  logic       [  BeatWords-1:0][WordW-1:0] beat_words;
  logic       [ MESH_IDX_W-1:0]            release_q;
  logic                                    slot_free;
  logic                                    emit;
  logic                                    emit_last;

  assign extract_next_skip = SkipW'(row_span(extract_skip));
  assign beat_words = ring_rdata;
  assign slot_free = ({1'b0, extract_row} < {1'b0, release_q} + (MESH_IDX_W + 1)'(RowSlots));
  assign emit = extract_active && live && slot_free && (window_count >= count_t'(VertWords));
  assign emit_last = emit && (extract_col == LastCol);

  // One ring read in flight at a time is enough, because a beat holds more
  // than two vertices and at most one vertex is written per clock.
  assign ring_read    = extract_active && live && !read_pending && (extract_pulled != extract_beats)
      && ring_landed[read_ptr[RingAddrW-1:0]] && (window_count <= count_t'(BeatWords));

  // Window fill and drain
  assign keep_count = window_count - (emit ? count_t'(VertWords) : '0);
  assign append_lead = read_first ? extract_skip : '0;
  assign append_count = read_pending ? count_t'(BeatWords) - count_t'(append_lead) : '0;

  // Release is registered, which only delays the reuse of a slot.
  always_ff @(posedge clk) begin
    if (!rst_n || frame.flush) begin
      release_q <= '0;
    end else begin
      release_q <= mesh.coord_release;
    end
  end

  // Row and column sequence
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      extract_active <= 1'b0;
      extract_row    <= '0;
      extract_col    <= '0;
      extract_skip   <= '0;
      extract_beats  <= '0;
      extract_pulled <= '0;
      read_ptr       <= '0;
      read_pending   <= 1'b0;
      read_first     <= 1'b0;
      read_err       <= 1'b0;
      row_err        <= 1'b0;
    end else if (frame.flush) begin
      extract_active <= cfg.mesh_en;
      extract_row    <= '0;
      extract_col    <= '0;
      extract_skip   <= '0;
      extract_beats  <= row_beats('0);
      extract_pulled <= '0;
      read_ptr       <= '0;
      read_pending   <= 1'b0;
      read_first     <= 1'b0;
      read_err       <= 1'b0;
      row_err        <= 1'b0;
    end else begin
      read_pending <= ring_read;
      if (ring_read) begin
        read_ptr       <= read_ptr + 1'b1;
        read_first     <= extract_pulled == '0;
        read_err       <= ring_err[read_ptr[RingAddrW-1:0]];
        extract_pulled <= extract_pulled + 1'b1;
      end

      if (emit_last) begin
        extract_active <= extract_row != LastRow;
        extract_row    <= extract_row + 1'b1;
        extract_col    <= '0;
        extract_skip   <= extract_next_skip;
        extract_beats  <= row_beats(extract_next_skip);
        extract_pulled <= '0;
        row_err        <= 1'b0;
      end else begin
        if (emit) begin
          extract_col <= extract_col + 1'b1;
        end
        if (read_pending) begin
          row_err <= row_err || read_err;
        end
      end
    end
  end

  // Word window
  always_ff @(posedge clk) begin
    if (!rst_n || frame.flush) begin
      window_count <= '0;
    end else if (emit_last) begin
      window_count <= '0;
    end else begin
      window_count <= keep_count + append_count;
    end
  end

  always_ff @(posedge clk) begin
    for (int k = 0; k < WindowWords; k++) begin
      skip_t word;
      word = SkipW'(count_t'(k) - keep_count + count_t'(append_lead));
      if (read_pending && (count_t'(k) >= keep_count) && (count_t'(k) < keep_count + append_count)) begin
        window[k] <= beat_words[word];
      end else if (emit && (k + VertWords < WindowWords)) begin
        window[k] <= window[k+VertWords];
      end
    end
  end

  // ==========================================================================
  // Buffer write stage
  // ==========================================================================
  logic                        write_en;
  logic                        write_last;
  logic                        write_err;
  logic       [MESH_IDX_W-1:0] write_row;
  logic       [MESH_IDX_W-1:0] write_col;
  mesh_vert_t                  write_data;
  logic       [MESH_IDX_W-1:0] rows_ready;
  logic                        done_en;

  // A vertex emitted in the flush clock belongs to the old frame and is
  // dropped here, or its row would be reported in the new frame.
  always_ff @(posedge clk) begin
    if (!rst_n || frame.flush) begin
      write_en   <= 1'b0;
      write_last <= 1'b0;
      write_err  <= 1'b0;
    end else begin
      write_en   <= emit;
      write_last <= emit_last;
      write_err  <= row_err || (read_pending && read_err);
    end
  end

  always_ff @(posedge clk) begin
    if (emit) begin
      write_row  <= extract_row;
      write_col  <= extract_col;
      write_data <= window[VertWords-1:0];
    end
  end

  assign done_en = write_en && write_last;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rows_ready   <= MESH_IDX_W'(MESH_CELLS);
      mesh_err_evt <= 1'b0;
    end else if (frame.flush) begin
      rows_ready   <= cfg.mesh_en ? '0 : MESH_IDX_W'(MESH_CELLS);
      mesh_err_evt <= 1'b0;
    end else begin
      if (done_en) begin
        rows_ready <= write_row;
      end
      mesh_err_evt <= done_en && write_err;
    end
  end

  assign mesh.rows_ready = rows_ready;

  // ==========================================================================
  // Row buffer
  // ==========================================================================
  pa_mesh_buf #(
      .SlotW(SlotW)
  ) u_buf (
      .clk            (clk),
      .rst_n          (rst_n),
      .clear          (frame.flush),
      .mesh_on        (mesh_on),
      .wr_en          (write_en),
      .wr_slot        (write_row[SlotW-1:0]),
      .wr_col         (write_col),
      .wr_data        (write_data),
      .done_en        (done_en),
      .done_slot      (write_row[SlotW-1:0]),
      .done_err       (write_err),
      .coord_rd_en    (mesh.coord_rd_en),
      .coord_rd_row   (mesh.coord_rd_row),
      .coord_rd_col   (mesh.coord_rd_col),
      .coord_rd_top   (mesh.coord_rd_top),
      .coord_rd_bottom(mesh.coord_rd_bottom),
      .scan_rd_en     (mesh.scan_rd_en),
      .scan_rd_row    (mesh.scan_rd_row),
      .scan_rd_col    (mesh.scan_rd_col),
      .scan_rd_top    (mesh.scan_rd_top),
      .scan_rd_bottom (mesh.scan_rd_bottom)
  );

endmodule
