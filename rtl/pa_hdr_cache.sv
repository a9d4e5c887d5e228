// ============================================================================
// pa_hdr_cache.sv : non-blocking tile header sector cache
// ============================================================================

module pa_hdr_cache
  import pa_pkg::*;
(
    input  logic                            clk,
    input  logic                            rst_n,
    input  logic                            flush,
    input  logic                            abort,
    input  logic           [AXI_ADDR_W-1:0] eb_base,
    input  logic           [AXI_ADDR_W-1:0] hdr_base,
    input  logic           [ SRC_DIM_W-1:0] src_w,
           pa_hdr_if.cache                  lk,
           pa_pref_if.hdr                   pref,
           pa_rd_if.client                  hdr_rd,
           pa_rd_if.client                  tile_rd,
           pa_dbg_if.eye                    dbg,
    output logic                            evt_hdr_err
);

  localparam int unsigned Lines = HDR_CACHE_SECTORS;
  localparam int unsigned Ways = 4;
  localparam int unsigned Sets = Lines / Ways;
  localparam int unsigned LineWidth = $clog2(Lines);
  localparam int unsigned WayWidth = $clog2(Ways);
  localparam int unsigned SetWidth = $clog2(Sets);
  localparam int unsigned ColShift = $clog2(HDR_BLOCK_COLS);
  localparam int unsigned RowShift = $clog2(HDR_BLOCK_ROWS);
  localparam int unsigned SecXWidth = TILE_X_W - ColShift;
  localparam int unsigned SecYWidth = TILE_Y_W - RowShift;
  localparam int unsigned TagWidth = SecYWidth + SecXWidth - SetWidth;
  localparam int unsigned ByteWidth = ColShift + RowShift;
  localparam int unsigned TileColW = SRC_DIM_W - $clog2(TILE_DIM);
  localparam int unsigned SecIdxW = TileColW + SecYWidth;
  localparam int unsigned TileIdxW = TileColW + TILE_Y_W + 1;
  localparam int unsigned Mshrs = HDR_IDS;
  localparam int unsigned MshrWidth = $clog2(Mshrs);
  localparam int unsigned Entries = FILL_RING_ENTRIES;
  localparam int unsigned EntryWidth = $clog2(Entries);
  localparam int unsigned BeatWidth = $clog2(SECTORS_PER_TILE);
  localparam int unsigned TileDepth = 4;
  localparam int unsigned TileCountW = $clog2(TileDepth + 1);
  localparam int unsigned DbgStatusBit = DBG_HDR_LINE_W;

  typedef enum logic [1:0] {
    LINE_INVALID = 2'd0,
    LINE_PENDING = 2'd1,
    LINE_VALID   = 2'd2,
    LINE_BAD     = 2'd3
  } line_state_e;

  typedef logic [LineWidth-1:0] line_t;
  typedef logic [EntryWidth-1:0] entry_t;
  typedef logic [MshrWidth-1:0] mshr_t;

  typedef struct packed {
    entry_t              entry;
    logic [TILE_X_W-1:0] tx;
    logic [TILE_Y_W-1:0] ty;
  } lookup_t;

  typedef struct packed {
    logic [TILE_X_W-1:0] tx;
    logic [TILE_Y_W-1:0] ty;
  } tile_pos_t;

  typedef struct packed {
    mshr_t              mshr;
    logic [SecIdxW-1:0] sector;
  } hdr_req_t;

  // Line status of a debug read with address bit 7 set
  typedef struct packed {
    logic [AXI_DATA_W-23-1:0] zero_high;
    logic [SecYWidth-1:0]     sector_row;
    logic [8-SecXWidth-1:0]   zero_col;
    logic [SecXWidth-1:0]     sector_col;
    logic [4:0]               zero_low;
    logic                     locked;
    line_state_e              state;
  } line_status_t;

  typedef struct packed {
    entry_t                entry;
    logic [AXI_ADDR_W-1:0] addr;
    logic [BeatWidth-1:0]  len;
  } tile_req_t;

  // Tree pseudo-LRU over four ways: bit 0 picks the half, bits 1 and 2 the
  // way within the left and right half.
  function automatic logic [WayWidth-1:0] plru_way(input logic [2:0] tree);
    return tree[0] ? {1'b1, tree[2]} : {1'b0, tree[1]};
  endfunction

  function automatic logic [2:0] plru_touch(input logic [2:0] tree, input logic [WayWidth-1:0] way);
    logic [2:0] next;
    next    = tree;
    next[0] = !way[1];
    if (way[1]) begin
      next[2] = !way[0];
    end else begin
      next[1] = !way[0];
    end
    return next;
  endfunction

  // ==========================================================================
  // State
  // ==========================================================================
  logic        [TagWidth-1:0] line_tag      [  Lines];
  line_state_e                line_state    [  Lines];
  logic        [   Lines-1:0] line_lock;
  logic        [         2:0] plru          [   Sets];

  logic        [   Mshrs-1:0] mshr_active;
  logic        [   Mshrs-1:0] mshr_done;
  logic        [   Mshrs-1:0] mshr_bad;
  line_t                      mshr_line     [  Mshrs];
  logic        [ Entries-1:0] wait_vec      [  Mshrs];

  tile_pos_t                  entry_pos     [Entries];

  // ==========================================================================
  // Input queues
  // ==========================================================================
  lookup_t                    lk_in;
  lookup_t                    lk_head;
  logic                       lk_head_valid;
  logic                       lk_pop;
  tile_pos_t                  pf_in;
  tile_pos_t                  pf_head;
  logic                       pf_head_valid;
  logic                       pf_in_ready;
  logic                       pf_pop;
  logic                       queue_flush;
  logic        [         1:0] lk_count;
  logic        [         1:0] pf_count;

  assign queue_flush = flush || abort;
  assign lk_in       = '{entry: lk.lk_entry, tx: lk.lk_tx, ty: lk.lk_ty};
  assign pf_in       = '{tx: pref.hdr_tx, ty: pref.hdr_ty};

  pa_fifo #(
      .DEPTH(2),
      .WIDTH($bits(lookup_t))
  ) u_lk_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (queue_flush),
      .in_valid (lk.lk_valid),
      .in_ready (lk.lk_ready),
      .in_data  (lk_in),
      .out_valid(lk_head_valid),
      .out_ready(lk_pop),
      .out_data (lk_head),
      .count    (lk_count)
  );

  // Prefetches are dropped while the frame is aborted.
  assign pref.hdr_ready = rst_n && (abort || pf_in_ready);

  pa_fifo #(
      .DEPTH(2),
      .WIDTH($bits(tile_pos_t))
  ) u_pf_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (queue_flush),
      .in_valid (pref.hdr_valid && !abort),
      .in_ready (pf_in_ready),
      .in_data  (pf_in),
      .out_valid(pf_head_valid),
      .out_ready(pf_pop),
      .out_data (pf_head),
      .count    (pf_count)
  );

  // ==========================================================================
  // Wake-up of waiting fills
  // ==========================================================================
  logic   [Entries-1:0] wake_vec;
  logic                 wake_any;
  entry_t               wake_entry;
  mshr_t                wake_mshr;

  always_comb begin
    wake_vec = '0;
    for (int m = 0; m < Mshrs; m++) begin
      wake_vec |= wait_vec[m] & {Entries{mshr_done[m]}};
    end
  end

  assign wake_any = |wake_vec;

  always_comb begin
    wake_entry = '0;
    for (int e = Entries - 1; e >= 0; e--) begin
      if (wake_vec[e]) begin
        wake_entry = entry_t'(e);
      end
    end
  end

  always_comb begin
    wake_mshr = '0;
    for (int m = Mshrs - 1; m >= 0; m--) begin
      if (mshr_done[m] && wait_vec[m][wake_entry]) begin
        wake_mshr = mshr_t'(m);
      end
    end
  end

  // ==========================================================================
  // Tag lookup
  // ==========================================================================
  logic                       use_lk;
  logic                       cand_valid;
  tile_pos_t                  cand;
  logic        [SetWidth-1:0] cand_set;
  logic        [TagWidth-1:0] cand_tag;
  logic        [    Ways-1:0] way_hit;
  logic        [    Ways-1:0] way_open;
  logic        [    Ways-1:0] way_empty;
  logic                       hit;
  logic        [WayWidth-1:0] hit_way;
  line_t                      hit_line;
  line_state_e                hit_state;
  logic        [WayWidth-1:0] victim_way;
  line_t                      victim_line;
  logic                       victim_ok;
  logic                       mshr_free;
  mshr_t                      mshr_new;
  mshr_t                      hit_mshr;

  assign use_lk     = lk_head_valid;
  assign cand_valid = lk_head_valid || pf_head_valid;
  assign cand       = use_lk ? tile_pos_t'{tx: lk_head.tx, ty: lk_head.ty} : pf_head;
  assign cand_set   = cand.tx[ColShift+:SetWidth];
  assign cand_tag   = {cand.ty[TILE_Y_W-1:RowShift], cand.tx[TILE_X_W-1:ColShift+SetWidth]};

  always_comb begin
    for (int w = 0; w < Ways; w++) begin
      line_t line;
      line         = {cand_set, WayWidth'(w)};
      way_hit[w]   = (line_state[line] != LINE_INVALID) && (line_tag[line] == cand_tag);
      way_open[w]  = !line_lock[line];
      way_empty[w] = line_state[line] == LINE_INVALID;
    end
  end

  always_comb begin
    hit_way = '0;
    for (int w = Ways - 1; w >= 0; w--) begin
      if (way_hit[w]) begin
        hit_way = WayWidth'(w);
      end
    end
  end

  assign hit       = |way_hit;
  assign hit_line  = {cand_set, hit_way};
  assign hit_state = line_state[hit_line];

  // Victim: an empty way, then the pseudo-LRU way, then any unlocked way
  always_comb begin
    logic [Ways-1:0] empty_open;
    empty_open = way_empty & way_open;
    victim_way = '0;
    if (empty_open != '0) begin
      for (int w = Ways - 1; w >= 0; w--) begin
        if (empty_open[w]) begin
          victim_way = WayWidth'(w);
        end
      end
    end else if (way_open[plru_way(plru[cand_set])]) begin
      victim_way = plru_way(plru[cand_set]);
    end else begin
      for (int w = Ways - 1; w >= 0; w--) begin
        if (way_open[w]) begin
          victim_way = WayWidth'(w);
        end
      end
    end
  end

  assign victim_ok   = |way_open;
  assign victim_line = {cand_set, victim_way};

  always_comb begin
    mshr_new = '0;
    for (int m = Mshrs - 1; m >= 0; m--) begin
      if (!mshr_active[m]) begin
        mshr_new = mshr_t'(m);
      end
    end
  end

  assign mshr_free = !(&mshr_active);

  always_comb begin
    hit_mshr = '0;
    for (int m = Mshrs - 1; m >= 0; m--) begin
      if (mshr_active[m] && !mshr_done[m] && mshr_line[m] == hit_line) begin
        hit_mshr = mshr_t'(m);
      end
    end
  end

  // ==========================================================================
  // Stage 1 actions
  // ==========================================================================
  logic  [TileCountW-1:0] tile_count;
  logic                   s2_valid;
  logic                   s3_valid;
  logic                   credit_ok;
  logic                   lookup_go;
  logic                   do_wake;
  logic                   do_hit_op;
  logic                   do_merge;
  logic                   do_miss;
  logic  [   SecIdxW-1:0] cand_sector;
  logic  [  TileColW-1:0] tile_cols;
  logic  [  TileColW-1:0] sector_cols;
  logic                   hreq_in_ready;
  logic                   dbg_pending;
  logic                   dbg_read;
  line_t                  dbg_line;

  // Every op in flight may still need a tile queue slot.
  assign credit_ok = (tile_count + TileCountW'(s2_valid) + TileCountW'(s3_valid))
      < TileCountW'(TileDepth);

  assign lookup_go = !abort && !dbg_pending && !wake_any && credit_ok && cand_valid
      && (hit || (victim_ok && mshr_free && hreq_in_ready));
  assign do_wake = !abort && !dbg_pending && wake_any && credit_ok;
  assign lk_pop = lookup_go && use_lk;
  assign pf_pop = lookup_go && !use_lk;
  assign do_hit_op = lk_pop && hit && (hit_state != LINE_PENDING);
  assign do_merge = lk_pop && hit && (hit_state == LINE_PENDING);
  assign do_miss = lookup_go && !hit;

  assign tile_cols = TileColW'(src_w >> $clog2(TILE_DIM));
  assign sector_cols = TileColW'(((TileColW + 1)'(tile_cols) + (TileColW + 1)'(HDR_BLOCK_COLS - 1)) >> ColShift);
  assign cand_sector = SecIdxW'(sector_cols * cand.ty[TILE_Y_W-1:RowShift])
      + SecIdxW'(cand.tx[TILE_X_W-1:ColShift]);

  // ==========================================================================
  // Header read queue
  // ==========================================================================
  hdr_req_t hreq_in;
  hdr_req_t hreq_head;
  logic [$clog2(Mshrs+1)-1:0] hreq_count;

  assign hreq_in = '{mshr: mshr_new, sector: cand_sector};

  pa_fifo #(
      .DEPTH(Mshrs),
      .WIDTH($bits(hdr_req_t))
  ) u_hreq_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (queue_flush),
      .in_valid (do_miss),
      .in_ready (hreq_in_ready),
      .in_data  (hreq_in),
      .out_valid(hdr_rd.req_valid),
      .out_ready(hdr_rd.req_ready),
      .out_data (hreq_head),
      .count    (hreq_count)
  );

  assign hdr_rd.req_addr = hdr_base + (AXI_ADDR_W'(hreq_head.sector) << $clog2(SECTOR_BYTES));
  assign hdr_rd.req_len  = '0;
  assign hdr_rd.req_tag  = RD_TAG_W'(hreq_head.mshr);

  // ==========================================================================
  // Line and MSHR state
  // ==========================================================================
  mshr_t fill_mshr;
  line_t fill_line;

  assign fill_mshr = mshr_t'(hdr_rd.rsp_tag);
  assign fill_line = mshr_line[fill_mshr];

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      line_lock   <= '0;
      mshr_active <= '0;
      mshr_done   <= '0;
      mshr_bad    <= '0;
      for (int l = 0; l < Lines; l++) begin
        line_state[l] <= LINE_INVALID;
      end
      for (int s = 0; s < Sets; s++) begin
        plru[s] <= '0;
      end
      for (int m = 0; m < Mshrs; m++) begin
        wait_vec[m] <= '0;
      end
    end else begin
      // Release of drained MSHRs
      for (int m = 0; m < Mshrs; m++) begin
        if (mshr_active[m] && mshr_done[m] && wait_vec[m] == '0) begin
          mshr_active[m]          <= 1'b0;
          line_lock[mshr_line[m]] <= 1'b0;
        end
      end

      // Sector return
      if (hdr_rd.rsp_valid) begin
        line_state[fill_line] <= hdr_rd.rsp_err ? LINE_BAD : LINE_VALID;
        mshr_done[fill_mshr]  <= 1'b1;
        mshr_bad[fill_mshr]   <= hdr_rd.rsp_err;
      end

      // Waiting fills
      if (abort) begin
        for (int m = 0; m < Mshrs; m++) begin
          wait_vec[m] <= '0;
        end
      end else begin
        if (do_wake) begin
          wait_vec[wake_mshr][wake_entry] <= 1'b0;
        end
        if (do_merge) begin
          wait_vec[hit_mshr][lk_head.entry] <= 1'b1;
        end
        if (do_miss) begin
          wait_vec[mshr_new] <= use_lk ? ({{(Entries - 1) {1'b0}}, 1'b1} << lk_head.entry) : '0;
        end
      end

      // Replacement order
      if (lookup_go && hit && hit_state != LINE_PENDING) begin
        plru[cand_set] <= plru_touch(plru[cand_set], hit_way);
      end else if (do_miss) begin
        plru[cand_set] <= plru_touch(plru[cand_set], victim_way);
      end

      // Miss allocation
      if (do_miss) begin
        line_state[victim_line] <= LINE_PENDING;
        line_lock[victim_line]  <= 1'b1;
        mshr_active[mshr_new]   <= 1'b1;
        mshr_done[mshr_new]     <= 1'b0;
        mshr_bad[mshr_new]      <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (do_miss) begin
      line_tag[victim_line] <= cand_tag;
      mshr_line[mshr_new]   <= victim_line;
    end
    if (do_merge || (do_miss && use_lk)) begin
      entry_pos[lk_head.entry] <= cand;
    end
  end

  // ==========================================================================
  // Stage 2: sector read
  // ==========================================================================
  entry_t                     s2_entry;
  tile_pos_t                  s2_pos;
  line_t                      s2_line;
  logic                       s2_bad;
  logic      [AXI_DATA_W-1:0] sector_data;

  always_ff @(posedge clk) begin
    if (!rst_n || flush || abort) begin
      s2_valid <= 1'b0;
    end else begin
      s2_valid <= do_wake || do_hit_op;
    end
  end

  always_ff @(posedge clk) begin
    if (do_wake) begin
      s2_entry <= wake_entry;
      s2_pos   <= entry_pos[wake_entry];
      s2_line  <= mshr_line[wake_mshr];
      s2_bad   <= mshr_bad[wake_mshr];
    end else if (do_hit_op) begin
      s2_entry <= lk_head.entry;
      s2_pos   <= cand;
      s2_line  <= hit_line;
      s2_bad   <= hit_state == LINE_BAD;
    end
  end

  pa_ram_1r1w #(
      .DEPTH(Lines),
      .WIDTH(AXI_DATA_W)
  ) u_ram (
      .clk  (clk),
      .we   (hdr_rd.rsp_valid),
      .waddr(fill_line),
      .wdata(hdr_rd.rsp_data),
      .re   (s2_valid || dbg_read),
      .raddr(s2_valid ? s2_line : dbg_line),
      .rdata(sector_data)
  );

  // ==========================================================================
  // Stage 3: header decode and tile request
  // ==========================================================================
  entry_t                    s3_entry;
  logic      [ByteWidth-1:0] s3_byte;
  logic                      s3_bad;
  logic      [ TileIdxW-1:0] s3_tile;
  tile_hdr_t                 header;
  logic                      code_err;
  logic                      tile_push;
  logic                      tile_in_ready;
  tile_req_t                 tile_in;
  tile_req_t                 tile_head;

  always_ff @(posedge clk) begin
    if (!rst_n || flush || abort) begin
      s3_valid <= 1'b0;
    end else begin
      s3_valid <= s2_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (s2_valid) begin
      s3_entry <= s2_entry;
      s3_byte  <= {s2_pos.ty[RowShift-1:0], s2_pos.tx[ColShift-1:0]};
      s3_bad   <= s2_bad;
      s3_tile  <= TileIdxW'(tile_cols * s2_pos.ty) + TileIdxW'(s2_pos.tx);
    end
  end

  assign header = tile_hdr_t'(sector_data[8*s3_byte+:8]);

  always_comb begin
    code_err = 1'b0;
    if (header.mode == MODE_RSVD || header.reserved != '0) begin
      code_err = 1'b1;
    end else if (header.mode == MODE_CONST && header.sectors_m1 != '0) begin
      code_err = 1'b1;
    end else if (header.mode == MODE_RAW && header.sectors_m1 != 3'(SECTORS_PER_TILE - 1)) begin
      code_err = 1'b1;
    end
  end

  assign lk.res_valid = s3_valid && !abort;
  assign lk.res_entry = s3_entry;
  assign lk.res_hdr = header;
  assign lk.res_err = s3_bad || code_err;

  assign tile_push = s3_valid && !s3_bad && !code_err;
  assign tile_in = '{
          entry: s3_entry,
          addr: eb_base + (AXI_ADDR_W'(s3_tile) << $clog2(TILE_BYTES)),
          len: header.sectors_m1
      };

  pa_fifo #(
      .DEPTH(TileDepth),
      .WIDTH($bits(tile_req_t))
  ) u_tile_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (queue_flush),
      .in_valid (tile_push),
      .in_ready (tile_in_ready),
      .in_data  (tile_in),
      .out_valid(tile_rd.req_valid),
      .out_ready(tile_rd.req_ready),
      .out_data (tile_head),
      .count    (tile_count)
  );

  assign tile_rd.req_addr = tile_head.addr;
  assign tile_rd.req_len  = AXI_LEN_W'(tile_head.len);
  assign tile_rd.req_tag  = RD_TAG_W'(tile_head.entry);

  // ==========================================================================
  // Debug readback
  // ==========================================================================
  // A debug read holds off stage 1 while it waits, so it takes the sector
  // RAM within two clocks however busy the lookups are. It sees the line as
  // it was before any update of the clock in which it reads.
  logic                        dbg_status;
  logic                        dbg_rsp;
  line_state_e                 dbg_state;
  logic                        dbg_locked;
  line_status_t                dbg_word;
  logic         [TagWidth-1:0] dbg_tag;

  assign dbg.req_ready = rst_n && !dbg_pending && !dbg_rsp;
  assign dbg_read      = dbg_pending && !s2_valid;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      dbg_pending <= 1'b0;
      dbg_rsp     <= 1'b0;
    end else begin
      dbg_rsp <= dbg_read;
      if (dbg.req_valid && dbg.req_ready) begin
        dbg_pending <= 1'b1;
      end else if (dbg_read) begin
        dbg_pending <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (dbg.req_valid && dbg.req_ready) begin
      dbg_line   <= dbg.req_addr[LineWidth-1:0];
      dbg_status <= dbg.req_addr[DbgStatusBit];
    end
    if (dbg_read) begin
      dbg_state  <= line_state[dbg_line];
      dbg_locked <= line_lock[dbg_line];
      dbg_tag    <= line_tag[dbg_line];
    end
  end

  always_comb begin
    dbg_word        = '0;
    dbg_word.state  = dbg_state;
    dbg_word.locked = dbg_locked;
    if (dbg_state != LINE_INVALID) begin
      dbg_word.sector_row = dbg_tag[TagWidth-1-:SecYWidth];
      dbg_word.sector_col = {dbg_tag[SecXWidth-SetWidth-1:0], dbg_line[LineWidth-1:WayWidth]};
    end
  end

  assign dbg.rsp_valid = dbg_rsp;
  assign dbg.rsp_err = 1'b0;
  assign dbg.rsp_data  = dbg_status ? AXI_DATA_W'(dbg_word)
      : ((dbg_state == LINE_VALID) ? sector_data : '0);

  // ==========================================================================
  // Events
  // ==========================================================================
  assign evt_hdr_err = (hdr_rd.rsp_valid && hdr_rd.rsp_err) || (s3_valid && !abort && !s3_bad && code_err);

  // verilator lint_off UNUSEDSIGNAL
  // The credit count keeps the tile queue from overflowing, and the tile
  // beats go to the fill ring. A debug read uses only the line and the
  // status bit of its address.
  logic unused_status;
  assign unused_status = ^{lk_count, pf_count, hreq_count, tile_in_ready, tile_rd.rsp_valid,
                           tile_rd.rsp_tag, tile_rd.rsp_data, tile_rd.rsp_last, tile_rd.rsp_err,
                           hdr_rd.rsp_last, dbg.req_target, dbg.req_addr};
  // verilator lint_on UNUSEDSIGNAL

endmodule
