// ============================================================================
// tb_hdr_cache.sv : header cache merges, errors and replacement
// ============================================================================

module tb_hdr_cache;
  import pa_pkg::*;

  localparam int unsigned Cols = 64;
  localparam int unsigned Rows = 64;
  localparam int unsigned SecCols = Cols / HDR_BLOCK_COLS;
  localparam int unsigned Sectors = SecCols * (Rows / HDR_BLOCK_ROWS);
  localparam int unsigned Entries = FILL_RING_ENTRIES;
  localparam int unsigned Watchdog = 20_000;

  localparam logic [AXI_ADDR_W-1:0] EbBase = 40'h0A_0000_0000;
  localparam logic [AXI_ADDR_W-1:0] HdrBase = 40'h0B_0000_1000;

  // ==========================================================================
  // Header contents, independent of the cache
  // ==========================================================================
  function automatic logic [7:0] header_of(input int tx, input int ty);
    int h;
    h = (tx * 7 + ty * 13) % 16;
    if (h == 0) begin
      return 8'hC7;
    end else if (h == 1) begin
      return 8'h08;
    end else if (h < 6) begin
      return 8'h00;
    end else if (h < 11) begin
      return 8'h87;
    end
    return 8'h40 | 8'(h % 8);
  endfunction

  function automatic bit code_error(input logic [7:0] hdr);
    if (hdr[7:6] == 2'd3 || hdr[5:3] != 3'd0) begin
      return 1'b1;
    end
    if (hdr[7:6] == 2'd0 && hdr[2:0] != 3'd0) begin
      return 1'b1;
    end
    return hdr[7:6] == 2'd2 && hdr[2:0] != 3'd7;
  endfunction

  function automatic int sector_of(input int tx, input int ty);
    return (ty / HDR_BLOCK_ROWS) * SecCols + tx / HDR_BLOCK_COLS;
  endfunction

  function automatic logic [AXI_DATA_W-1:0] sector_data(input int sector);
    logic [AXI_DATA_W-1:0] data;
    for (int k = 0; k < SECTOR_BYTES; k++) begin
      data[8*k+:8] = header_of(
          (sector % SecCols) * HDR_BLOCK_COLS + k % HDR_BLOCK_COLS,
          (sector / SecCols) * HDR_BLOCK_ROWS + k / HDR_BLOCK_COLS
      );
    end
    return data;
  endfunction

  // ==========================================================================
  // DUT
  // ==========================================================================
  logic   clk = 1'b0;
  logic   rst_n;
  logic   flush;
  logic   abort;
  longint cycle = 0;
  logic   evt_hdr_err;

  always #5 clk = !clk;

  always_ff @(posedge clk) begin
    cycle <= cycle + 1;
  end

  pa_hdr_if lk ();
  pa_pref_if pref ();
  pa_rd_if hdr_rd ();
  pa_rd_if tile_rd ();
  pa_dbg_if dbg ();

  pa_hdr_cache u_dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .flush      (flush),
      .abort      (abort),
      .eb_base    (EbBase),
      .hdr_base   (HdrBase),
      .src_w      (SRC_DIM_W'(Cols * TILE_DIM)),
      .lk         (lk.cache),
      .pref       (pref.hdr),
      .hdr_rd     (hdr_rd.client),
      .tile_rd    (tile_rd.client),
      .dbg        (dbg.eye),
      .evt_hdr_err(evt_hdr_err)
  );

  assign pref.tile_valid = '0;
  assign pref.tile_ready = '0;
  assign pref.tile_tx    = '0;
  assign pref.tile_ty    = '0;

  // ==========================================================================
  // Header read model
  // ==========================================================================
  typedef struct {
    int     tag;
    int     sector;
    longint due;
  } hreq_t;

  hreq_t       hreqs              [      $];
  int          rsp_sector;
  bit          requested          [Sectors];
  bit          hold_reads = 1'b0;
  bit          bad                [Sectors];
  int unsigned lat_max = 20;
  int          hdr_reads = 0;
  int          hdr_err_events = 0;
  int          errors = 0;

  // Refused header reads
  bit          refuse_reads = 1'b0;
  bit          refuse_random = 1'b0;
  int unsigned refuse_left = 0;

  always_ff @(posedge clk) begin
    if (refuse_left != 0) begin
      refuse_left <= refuse_left - 1;
    end else if (refuse_random && $urandom_range(0, 15) == 0) begin
      refuse_left <= $urandom_range(1, 60);
    end
  end

  assign hdr_rd.req_ready = rst_n && !refuse_reads && refuse_left == 0;

  always_ff @(posedge clk) begin
    hdr_rd.rsp_valid <= 1'b0;
    if (!rst_n) begin
      hreqs.delete();
    end else begin
      if (hdr_rd.req_valid && hdr_rd.req_ready) begin
        hreq_t r;
        r.tag    = int'(hdr_rd.req_tag);
        r.sector = int'(hdr_rd.req_addr - HdrBase) / SECTOR_BYTES;
        r.due    = cycle + longint'($urandom_range(2, lat_max));
        if (hdr_rd.req_len != '0 || hdr_rd.req_addr[4:0] != '0) begin
          $error("tb_hdr_cache: bad header read %h len %0d", hdr_rd.req_addr, hdr_rd.req_len);
          errors <= errors + 1;
        end
        hreqs.push_back(r);
        requested[r.sector] = 1'b1;
        hdr_reads <= hdr_reads + 1;
      end
      if (!hold_reads && hreqs.size() != 0) begin
        int k;
        k = -1;
        foreach (hreqs[i]) begin
          if (k < 0 && hreqs[i].due <= cycle) begin
            k = i;
          end
        end
        if (k >= 0) begin
          hdr_rd.rsp_valid <= 1'b1;
          hdr_rd.rsp_tag   <= RD_TAG_W'(hreqs[k].tag);
          hdr_rd.rsp_data  <= sector_data(hreqs[k].sector);
          hdr_rd.rsp_last  <= 1'b1;
          hdr_rd.rsp_err   <= bad[hreqs[k].sector];
          rsp_sector       <= hreqs[k].sector;
          hreqs.delete(k);
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    tile_ready_q <= $urandom_range(0, 3) != 0;
  end

  assign tile_rd.req_ready = rst_n && tile_ready_q;
  assign tile_rd.rsp_valid = 1'b0;
  assign tile_rd.rsp_tag   = '0;
  assign tile_rd.rsp_data  = '0;
  assign tile_rd.rsp_last  = 1'b0;
  assign tile_rd.rsp_err   = 1'b0;

  // ==========================================================================
  // Lookups and results
  // ==========================================================================
  int     ent_tx         [Entries];
  int     ent_ty         [Entries];
  bit     ent_busy       [Entries];
  int     ent_seq        [Entries];
  int     res_seq        [Entries];
  int     tile_seq       [Entries];
  bit     ent_err        [Entries];
  longint ent_res_at     [Entries];
  int     results = 0;
  logic   tile_ready_q;
  bit     pf_busy = 1'b0;

  initial begin
    for (int e = 0; e < Entries; e++) begin
      res_seq[e]  = 0;
      tile_seq[e] = 0;
    end
  end
  int tile_reqs = 0;

  always_ff @(posedge clk) begin
    if (rst_n) begin
      if (lk.res_valid) begin
        int         e;
        logic [7:0] hdr;
        bit         want_err;
        e        = int'(lk.res_entry);
        hdr      = header_of(ent_tx[e], ent_ty[e]);
        want_err = bad[sector_of(ent_tx[e], ent_ty[e])] || code_error(hdr);
        if (!ent_busy[e] || res_seq[e] == ent_seq[e]) begin
          $error("tb_hdr_cache: unexpected result for entry %0d", e);
          errors <= errors + 1;
        end
        if (lk.res_err != want_err || (!want_err && lk.res_hdr != hdr)) begin
          $error(
              "tb_hdr_cache: entry %0d tile (%0d, %0d) result %02h err %0b, expected %02h err %0b",
              e, ent_tx[e], ent_ty[e], lk.res_hdr, lk.res_err, hdr, want_err);
          errors <= errors + 1;
        end
        res_seq[e]    <= ent_seq[e];
        ent_err[e]    <= lk.res_err;
        ent_res_at[e] <= cycle;
        results       <= results + 1;
      end
      if (tile_rd.req_valid && tile_rd.req_ready) begin
        int                    e;
        logic [AXI_ADDR_W-1:0] addr;
        e    = int'(tile_rd.req_tag);
        addr = EbBase + AXI_ADDR_W'(TILE_BYTES * (ent_ty[e] * Cols + ent_tx[e]));
        if (tile_rd.req_addr != addr || tile_rd.req_len != AXI_LEN_W'(header_of(
                ent_tx[e], ent_ty[e]
            ) & 8'h07) || tile_seq[e] == ent_seq[e]) begin
          $error("tb_hdr_cache: tile request entry %0d addr %h len %0d", e, tile_rd.req_addr,
                 tile_rd.req_len);
          errors <= errors + 1;
        end
        tile_seq[e] <= ent_seq[e];
        tile_reqs   <= tile_reqs + 1;
      end
      if (evt_hdr_err) begin
        hdr_err_events <= hdr_err_events + 1;
      end
    end
  end

  int lk_taken = 0;
  int pf_taken = 0;

  always_ff @(posedge clk) begin
    if (lk.lk_valid && lk.lk_ready) begin
      lk_taken <= lk_taken + 1;
    end
    if (pref.hdr_valid && pref.hdr_ready) begin
      pf_taken <= pf_taken + 1;
    end
  end

  // Inputs change on the falling edge, and a handshake is seen through the
  // counters above, so that no process races the rising edge.
  task automatic lookup(input int e, input int tx, input int ty);
    longint start;
    int     taken;
    ent_tx[e]   = tx;
    ent_ty[e]   = ty;
    ent_busy[e] = 1'b1;
    ent_seq[e]  = ent_seq[e] + 1;
    @(negedge clk);
    taken       = lk_taken;
    lk.lk_valid = 1'b1;
    lk.lk_entry = 6'(e);
    lk.lk_tx    = TILE_X_W'(tx);
    lk.lk_ty    = TILE_Y_W'(ty);
    start       = cycle;
    do begin
      @(negedge clk);
      if (cycle - start > Watchdog) begin
        $fatal(1, "tb_hdr_cache: lookup of entry %0d never taken", e);
      end
    end while (lk_taken == taken);
    lk.lk_valid = 1'b0;
  endtask

  task automatic wait_result(input int e);
    longint start;
    start = cycle;
    while (res_seq[e] != ent_seq[e]) begin
      @(posedge clk);
      if (cycle - start > Watchdog) begin
        $fatal(1, "tb_hdr_cache: no result for entry %0d", e);
      end
    end
  endtask

  task automatic retire(input int e);
    wait_result(e);
    repeat (4) @(posedge clk);
    if (!ent_err[e] && tile_seq[e] != ent_seq[e]) begin
      $error("tb_hdr_cache: entry %0d has no tile request", e);
      errors++;
    end
    if (ent_err[e] && tile_seq[e] == ent_seq[e]) begin
      $error("tb_hdr_cache: failed entry %0d requested a tile", e);
      errors++;
    end
    ent_busy[e] = 1'b0;
  endtask

  task automatic prefetch(input int tx, input int ty);
    int taken;
    pf_busy = 1'b1;
    @(negedge clk);
    taken          = pf_taken;
    pref.hdr_valid = 1'b1;
    pref.hdr_tx    = TILE_X_W'(tx);
    pref.hdr_ty    = TILE_Y_W'(ty);
    do begin
      @(negedge clk);
    end while (pf_taken == taken);
    pref.hdr_valid = 1'b0;
    pf_busy        = 1'b0;
  endtask

  function automatic void check(input bit cond, input string what);
    if (!cond) begin
      $error("tb_hdr_cache: %s", what);
      errors++;
    end
  endfunction

  // ==========================================================================
  // Debug reads
  // ==========================================================================
  // Expected contents come from the header function, the read model's error
  // flags and the clock at which the cache took each sector read.
  localparam int unsigned Lines = HDR_CACHE_SECTORS;
  localparam int unsigned Sets = Lines / 4;

  longint                  fill_edge              [Sectors];
  int                      dbg_taken = 0;
  int                      dbg_rsps = 0;
  longint                  dbg_take_edge;
  longint                  dbg_rsp_edge;
  logic   [AXI_DATA_W-1:0] dbg_rsp_data;
  int                      dbg_reads = 0;
  bit                      dbg_outstanding = 1'b0;

  initial begin
    for (int k = 0; k < Sectors; k++) begin
      fill_edge[k] = -1;
    end
  end

  always_ff @(posedge clk) begin
    if (rst_n && hdr_rd.rsp_valid) begin
      fill_edge[rsp_sector] <= cycle;
    end
    if (dbg.req_valid && dbg.req_ready) begin
      dbg_taken     <= dbg_taken + 1;
      dbg_take_edge <= cycle;
    end
    if (dbg.rsp_valid) begin
      if (!dbg_outstanding) begin
        $error("tb_hdr_cache: debug response without a request");
        errors <= errors + 1;
      end
      if (dbg.rsp_err) begin
        $error("tb_hdr_cache: debug read of the header cache returned ERR");
        errors <= errors + 1;
      end
      dbg_rsps     <= dbg_rsps + 1;
      dbg_rsp_edge <= cycle;
      dbg_rsp_data <= dbg.rsp_data;
    end
  end

  task automatic debug_read(input int line, input bit status, output logic [AXI_DATA_W-1:0] data,
                            output longint rsp_edge);
    int     taken;
    int     rsps;
    longint start;
    @(negedge clk);
    taken           = dbg_taken;
    rsps            = dbg_rsps;
    dbg_outstanding = 1'b1;
    dbg.req_valid   = 1'b1;
    dbg.req_target  = DBG_HDR_CACHE;
    dbg.req_addr    = DBG_ADDR_W'({status, 7'(line)});
    start           = cycle;
    do begin
      @(negedge clk);
      if (cycle - start > Watchdog) begin
        $fatal(1, "tb_hdr_cache: debug read of line %0d never taken", line);
      end
    end while (dbg_taken == taken);
    dbg.req_valid = 1'b0;
    while (dbg_rsps == rsps) begin
      @(negedge clk);
      if (cycle - start > Watchdog) begin
        $fatal(1, "tb_hdr_cache: debug read of line %0d never answered", line);
      end
    end
    dbg_outstanding = 1'b0;
    data            = dbg_rsp_data;
    rsp_edge        = dbg_rsp_edge;
    dbg_reads++;
    // The read takes the sector RAM at most two clocks after it is taken
    check(dbg_rsp_edge - dbg_take_edge <= 3, $sformatf(
          "debug read of line %0d answered %0d clocks after it was taken",
          line,
          dbg_rsp_edge - dbg_take_edge
          ));
  endtask

  typedef struct {
    int state;
    bit locked;
    int sector;
  } line_view_t;

  // Status of one line, checked against the organization of the cache
  task automatic read_status(input int line, output line_view_t view);
    logic   [AXI_DATA_W-1:0] word;
    longint                  edge_at;
    int                      col;
    int                      row;
    debug_read(line, 1'b1, word, edge_at);
    view.state  = int'(word[1:0]);
    view.locked = word[2];
    col         = int'(word[13:8]);
    row         = int'(word[22:16]);
    view.sector = row * SecCols + col;
    check(word[7:3] == '0 && word[15:14] == '0 && word[AXI_DATA_W-1:23] == '0, $sformatf(
          "line %0d status has reserved bits set: %h", line, word[63:0]));
    if (view.state == 0) begin
      check(col == 0 && row == 0 && !view.locked, $sformatf(
            "invalid line %0d reports sector (%0d, %0d) locked %0b", line, col, row, view.locked));
    end else begin
      check(col % Sets == line / 4, $sformatf("line %0d holds sector column %0d", line, col));
      check(col < SecCols && view.sector < Sectors && requested[view.sector], $sformatf(
            "line %0d holds sector (%0d, %0d), which was never read", line, col, row));
    end
  endtask

  // Every line of a quiet cache: status, data and one line per sector
  task automatic check_all_lines(input string what, output int valid_lines);
    int owner[int];
    valid_lines = 0;
    for (int line = 0; line < Lines; line++) begin
      line_view_t                  view;
      logic       [AXI_DATA_W-1:0] data;
      longint                      edge_at;
      read_status(line, view);
      debug_read(line, 1'b0, data, edge_at);
      if (view.state == 2) begin
        valid_lines++;
        check(!bad[view.sector] && data == sector_data(view.sector), $sformatf(
              "%s: line %0d sector %0d data %h", what, line, view.sector, data[63:0]));
      end else begin
        check(data == '0, $sformatf(
              "%s: line %0d in state %0d returned data", what, line, view.state));
      end
      if (view.state == 3) begin
        check(bad[view.sector], $sformatf(
              "%s: line %0d holds good sector %0d as bad", what, line, view.sector));
      end
      if (view.state != 0) begin
        check(!owner.exists(view.sector), $sformatf(
              "%s: sector %0d in lines %0d and %0d", what, view.sector, owner[view.sector], line));
        owner[view.sector] = line;
      end
    end
  endtask

  // Line of set (column mod 32) that reports the sector, or -1
  task automatic find_line(input int sector, output int found, output line_view_t view);
    found = -1;
    for (int way = 0; way < 4; way++) begin
      line_view_t v;
      int         line;
      line = 4 * ((sector % SecCols) % Sets) + way;
      read_status(line, v);
      if (v.state != 0 && v.sector == sector) begin
        found = line;
        view  = v;
      end
    end
  endtask

  // Pending and locked line of a sector whose read is not yet taken. The
  // status word is decoded here, because read_status expects every line's
  // sector to have been read already.
  task automatic find_unread(input int sector, output int found);
    found = -1;
    for (int way = 0; way < 4; way++) begin
      logic   [AXI_DATA_W-1:0] word;
      longint                  edge_at;
      int                      line;
      line = 4 * ((sector % SecCols) % Sets) + way;
      debug_read(line, 1'b1, word, edge_at);
      if (word[1:0] == 2'd1 && word[2] && int'(word[22:16]) * SecCols + int'(word[13:8]) == sector)
      begin
        found = line;
      end
    end
  endtask

  // ==========================================================================
  // Scenarios
  // ==========================================================================
  int reads_before;
  int events_before;
  int next_entry;
  int valid_count;

  initial begin
    rst_n          = 1'b0;
    flush          = 1'b0;
    abort          = 1'b0;
    lk.lk_valid    = 1'b0;
    pref.hdr_valid = 1'b0;
    dbg.req_valid  = 1'b0;
    dbg.req_target = DBG_HDR_CACHE;
    dbg.req_addr   = '0;
    for (int e = 0; e < Entries; e++) begin
      ent_busy[e] = 1'b0;
      ent_seq[e]  = 0;
    end
    repeat (10) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);

    // Every line reads empty after reset
    check_all_lines("after reset", valid_count);
    check(valid_count == 0, "valid line after reset");

    // Merged misses: six fills on one sector while its read is held
    hold_reads   = 1'b1;
    reads_before = hdr_reads;
    for (int e = 0; e < 6; e++) begin
      lookup(e, 8 + e, 4 + e % 4);
    end
    repeat (30) @(posedge clk);
    check(hdr_reads == reads_before + 1, "merged misses did not share one read");
    check(results == 0, "result before the sector arrived");
    begin
      int                          line;
      line_view_t                  view;
      logic       [AXI_DATA_W-1:0] data;
      longint                      edge_at;
      find_line(sector_of(8, 4), line, view);
      check(line >= 0 && view.state == 1 && view.locked, $sformatf(
            "pending sector: line %0d state %0d locked %0b", line, view.state, view.locked));
      if (line >= 0) begin
        debug_read(line, 1'b0, data, edge_at);
        check(data == '0, "pending line returned data");
      end
    end
    hold_reads = 1'b0;
    for (int e = 0; e < 6; e++) begin
      retire(e);
    end
    begin
      int         line;
      line_view_t view;
      find_line(sector_of(8, 4), line, view);
      check(line >= 0 && view.state == 2 && !view.locked, $sformatf(
            "filled sector: line %0d state %0d locked %0b", line, view.state, view.locked));
    end
    check_all_lines("after merged misses", valid_count);
    check(valid_count == 1, $sformatf("%0d valid lines after one sector read", valid_count));
    $display("tb_hdr_cache: merged misses: 6 fills, %0d header read", hdr_reads - reads_before);

    // Hit under miss: a held miss on another sector does not block a hit
    hold_reads = 1'b1;
    lookup(6, 40, 20);
    lookup(7, 9, 5);
    wait_result(7);
    check(res_seq[6] != ent_seq[6], "miss completed while its read was held");
    hold_reads = 1'b0;
    retire(6);
    retire(7);
    $display("tb_hdr_cache: hit under miss: hit served at cycle %0d, miss at %0d", ent_res_at[7],
             ent_res_at[6]);

    // Error sector with pending and merged fills
    bad[sector_of(16, 8)] = 1'b1;
    hold_reads    = 1'b1;
    reads_before  = hdr_reads;
    events_before = hdr_err_events;
    for (int e = 8; e < 13; e++) begin
      lookup(e, 16 + e % 8, 8 + e % 4);
    end
    repeat (10) @(posedge clk);
    hold_reads = 1'b0;
    for (int e = 8; e < 13; e++) begin
      retire(e);
      check(ent_err[e], "fill on a bad sector did not fail");
    end
    lookup(13, 17, 9);
    retire(13);
    check(ent_err[13], "hit on a bad sector did not fail");
    check(hdr_reads == reads_before + 1, "bad sector read more than once");
    check(hdr_err_events == events_before + 1, "bad sector raised other than one event");
    begin
      int         line;
      line_view_t view;
      find_line(sector_of(16, 8), line, view);
      check(line >= 0 && view.state == 3, $sformatf(
            "bad sector: line %0d state %0d", line, view.state));
    end
    check_all_lines("after the bad sector", valid_count);
    $display("tb_hdr_cache: error sector: 6 failed fills, %0d header read, %0d event",
             hdr_reads - reads_before, hdr_err_events - events_before);

    // Replacement of the bad sector: four other sectors of its set evict it
    bad[sector_of(16, 8)] = 1'b0;
    for (int k = 0; k < 4; k++) begin
      lookup(14 + k, 16, 16 + 4 * k);
      retire(14 + k);
    end
    reads_before = hdr_reads;
    lookup(18, 17, 9);
    retire(18);
    check(hdr_reads == reads_before + 1, "replaced bad sector was not read again");
    check(!ent_err[18], "replaced sector still failed");
    $display("tb_hdr_cache: replacement: bad sector read again, entry 18 err %0b", ent_err[18]);

    // Prefetched sector serves a later fill without a read
    prefetch(56, 60);
    repeat (40) @(posedge clk);
    reads_before = hdr_reads;
    lookup(19, 57, 61);
    retire(19);
    check(hdr_reads == reads_before, "prefetched sector was read again");

    // A debug read meeting the fill of its line: the result holds the
    // sector exactly when the cache took the read response at least two
    // clocks before the debug response.
    begin
      int seen_before;
      int seen_after;
      seen_before = 0;
      seen_after  = 0;
      for (int k = 0; k < 8; k++) begin
        int                          sector;
        int                          line;
        line_view_t                  view;
        logic       [AXI_DATA_W-1:0] data;
        longint                      edge_at;
        sector     = sector_of(8 * k, 40);
        hold_reads = 1'b1;
        prefetch(8 * k, 40);
        repeat (10) @(posedge clk);
        find_line(sector, line, view);
        check(line >= 0 && view.state == 1, $sformatf("race %0d: sector not pending", k));
        fork
          begin
            repeat (k) @(posedge clk);
            hold_reads = 1'b0;
          end
          debug_read(line, 1'b0, data, edge_at);
        join
        if (fill_edge[sector] >= 0 && fill_edge[sector] <= edge_at - 2) begin
          seen_after++;
          check(data == sector_data(sector), $sformatf(
                "race %0d: fill at %0d, response at %0d, data %h",
                k,
                fill_edge[sector],
                edge_at,
                data[63:0]
                ));
        end else begin
          seen_before++;
          check(data == '0, $sformatf(
                "race %0d: fill at %0d, response at %0d, data %h",
                k,
                fill_edge[sector],
                edge_at,
                data[63:0]
                ));
        end
        repeat (30) @(posedge clk);
      end
      check(seen_before > 0 && seen_after > 0, $sformatf(
            "race sweep saw %0d reads before and %0d after the fill", seen_before, seen_after));
      $display("tb_hdr_cache: debug read against fill: %0d before, %0d after", seen_before,
               seen_after);
    end

    // Full read queue: one miss per MSHR waits while every header read is
    // refused, and a hit is still served behind them. The refusal changes on
    // the falling edge, so that the cache and its checkers see the same ready.
    @(negedge clk);
    refuse_reads = 1'b1;
    reads_before = hdr_reads;
    for (int k = 0; k < HDR_IDS; k++) begin
      lookup(20 + k, 8 * k + 1, 49);
    end
    repeat (20) @(posedge clk);
    check(hdr_reads == reads_before, "header read taken while reads were refused");
    for (int k = 0; k < HDR_IDS; k++) begin
      int line;
      check(res_seq[20+k] != ent_seq[20+k], $sformatf(
            "refused miss %0d completed without its read", k));
      find_unread(sector_of(8 * k + 1, 49), line);
      check(line >= 0, $sformatf("refused miss %0d has no pending locked line", k));
    end
    lookup(28, 9, 5);
    wait_result(28);
    check(hdr_reads == reads_before, "hit behind the full read queue issued a read");
    @(negedge clk);
    refuse_reads = 1'b0;
    for (int k = 0; k < HDR_IDS; k++) begin
      retire(20 + k);
    end
    retire(28);
    check(hdr_reads == reads_before + HDR_IDS, $sformatf(
          "%0d header reads for %0d refused misses", hdr_reads - reads_before, HDR_IDS));
    $display("tb_hdr_cache: full read queue: %0d misses held, hit served at cycle %0d",
             HDR_IDS, ent_res_at[28]);

    // Random lookups and prefetches over a few bad sectors, with header
    // reads refused in random stretches
    for (int s = 0; s < Sectors; s++) begin
      bad[s] = ($urandom_range(0, 15) == 0);
    end
    lat_max       = 200;
    next_entry    = 20;
    refuse_random = 1'b1;
    fork
      begin : random_debug
        forever begin
          int                      line;
          int                      col;
          logic   [AXI_DATA_W-1:0] data;
          longint                  edge_at;
          repeat ($urandom_range(0, 30)) @(posedge clk);
          line = int'($urandom_range(0, Lines - 1));
          debug_read(line, 1'b0, data, edge_at);
          if (data != '0) begin
            bit matched;
            matched = 1'b0;
            for (int row = 0; row < Rows / HDR_BLOCK_ROWS; row++) begin
              for (col = line / 4; col < SecCols; col += Sets) begin
                if (data == sector_data(row * SecCols + col)) begin
                  matched = 1'b1;
                end
              end
            end
            check(matched, $sformatf("line %0d under traffic returned %h", line, data[63:0]));
          end
        end
      end
    join_none
    for (int n = 0; n < 3000; n++) begin
      int e;
      e = next_entry;
      next_entry = (next_entry + 1) % Entries;
      if (ent_busy[e]) begin
        retire(e);
      end
      if ($urandom_range(0, 9) == 0 && !pf_busy) begin
        fork
          prefetch(int'($urandom_range(0, Cols - 1)), int'($urandom_range(0, Rows - 1)));
        join_none
      end
      lookup(e, int'($urandom_range(0, Cols - 1)), int'($urandom_range(0, 15)) + 16 * (n / 1000));
    end
    for (int e = 0; e < Entries; e++) begin
      if (ent_busy[e]) begin
        retire(e);
      end
    end
    wait (!dbg_outstanding);
    disable random_debug;
    refuse_random = 1'b0;
    wait (refuse_left == 0 && !hdr_rd.req_valid);
    $display("tb_hdr_cache: random: %0d results, %0d tile requests, %0d header reads", results,
             tile_reqs, hdr_reads);
    repeat (10) @(posedge clk);
    while (hreqs.size() != 0) begin
      @(posedge clk);
    end
    repeat (10) @(posedge clk);
    check_all_lines("after random traffic", valid_count);
    check(valid_count > 0, "no valid line after random traffic");

    // The flush empties every line
    @(negedge clk);
    flush = 1'b1;
    @(negedge clk);
    flush = 1'b0;
    check_all_lines("after flush", valid_count);
    check(valid_count == 0, "valid line after flush");
    $display("tb_hdr_cache: %0d debug reads", dbg_reads);

    repeat (20) @(posedge clk);
    if (errors == 0) begin
      $display("tb_hdr_cache: PASS");
    end else begin
      $fatal(1, "tb_hdr_cache: FAIL with %0d errors", errors);
    end
    $finish;
  end

endmodule
