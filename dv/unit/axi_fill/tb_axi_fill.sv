// ============================================================================
// tb_axi_fill.sv : fill path against a reordering AXI memory model
// ============================================================================

module tb_axi_fill;
  import pa_pkg::*;
  import tb_axi_fill_pkg::*;

  localparam int unsigned Cols = 64;
  localparam int unsigned Rows = 32;
  localparam int unsigned RawRows = 16;
  localparam int unsigned Tiles = Cols * Rows;
  localparam int unsigned SecCols = (Cols + HDR_BLOCK_COLS - 1) / HDR_BLOCK_COLS;
  localparam int unsigned SecRows = (Rows + HDR_BLOCK_ROWS - 1) / HDR_BLOCK_ROWS;
  localparam int unsigned Watchdog = 400_000;
  localparam int unsigned IdCount = 2 ** AXI_ID_W;
  localparam int unsigned LayerReads = 16;

  localparam logic [AXI_ADDR_W-1:0] EbBase = 40'h12_3400_0000;
  localparam logic [AXI_ADDR_W-1:0] HdrBase = 40'h45_6780_0020;
  localparam logic [AXI_ADDR_W-1:0] MeshBase = 40'h70_0000_0000;
  localparam logic [AXI_ADDR_W-1:0] LayerBase = 40'h71_0000_0000;
  localparam logic [AXI_ADDR_W-1:0] DebugBase = 40'h72_0000_0000;

  // ==========================================================================
  // Tile image from the encoder
  // ==========================================================================
  logic [AXI_DATA_W-1:0] tile_beats  [Tiles] [SECTORS_PER_TILE];
  logic [     PIX_W-1:0] tile_pix    [Tiles] [        TILE_PIX];
  logic [           7:0] tile_hdr    [Tiles];
  logic                  tile_hdr_err[Tiles];
  logic                  tile_fmt_err[Tiles];
  logic [     PIX_W-1:0] fallback;

  task automatic load_image(input string path);
    int           fd;
    int           code;
    int           count;
    int           hdr;
    int           flags [5];
    string        tag;
    string        name;
    logic  [31:0] word;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      $fatal(1, "tb_axi_fill: cannot open %s", path);
    end
    code = $fscanf(fd, "%s %h", tag, word);
    fallback = word[PIX_W-1:0];
    code = $fscanf(fd, "%s %s %d", tag, name, count);
    if (count != Tiles) begin
      $fatal(1, "tb_axi_fill: image holds %0d tiles", count);
    end
    for (int t = 0; t < Tiles; t++) begin
      code = $fscanf(fd, "%s %h %d %d %d %d %d", tag, hdr, flags[0], flags[1], flags[2], flags[3],
                     flags[4]);
      if (code != 7 || tag != "T") begin
        $fatal(1, "tb_axi_fill: bad tile record %0d", t);
      end
      tile_hdr[t]     = 8'(hdr);
      tile_hdr_err[t] = flags[0] != 0;
      tile_fmt_err[t] = flags[4] != 0;
      for (int b = 0; b < SECTORS_PER_TILE; b++) begin
        code = $fscanf(fd, "%h", tile_beats[t][b]);
      end
      for (int p = 0; p < TILE_PIX; p++) begin
        code = $fscanf(fd, "%h", word);
        tile_pix[t][p] = word[PIX_W-1:0];
      end
    end
    $fclose(fd);
  endtask

  // Two header sectors in the mixed rows always answer with an error.
  function automatic bit bad_sector(input int sector);
    return sector == (5 * SecCols + 2) || sector == (6 * SecCols + 5);
  endfunction

  function automatic int sector_of(input int tile);
    return (tile / Cols / HDR_BLOCK_ROWS) * SecCols + (tile % Cols) / HDR_BLOCK_COLS;
  endfunction

  // ==========================================================================
  // Memory contents
  // ==========================================================================
  function automatic logic [AXI_DATA_W-1:0] mem_beat(input logic [AXI_ADDR_W-1:0] addr);
    logic [AXI_DATA_W-1:0] data;
    if (addr >= EbBase && addr < EbBase + AXI_ADDR_W'(TILE_BYTES * Tiles)) begin
      int offset;
      offset = int'(addr - EbBase);
      return tile_beats[offset/TILE_BYTES][(offset%TILE_BYTES)/AXI_BEAT_BYTES];
    end
    if (addr >= HdrBase && addr < HdrBase + AXI_ADDR_W'(SECTOR_BYTES * SecCols * SecRows)) begin
      int sector;
      sector = int'(addr - HdrBase) / SECTOR_BYTES;
      data   = '0;
      for (int k = 0; k < SECTOR_BYTES; k++) begin
        int tx;
        int ty;
        tx = (sector % SecCols) * HDR_BLOCK_COLS + k % HDR_BLOCK_COLS;
        ty = (sector / SecCols) * HDR_BLOCK_ROWS + k / HDR_BLOCK_COLS;
        if (tx < Cols && ty < Rows) begin
          data[8*k+:8] = tile_hdr[ty*Cols+tx];
        end
      end
      return data;
    end
    return row_pattern(addr);
  endfunction

  // ==========================================================================
  // Clock, reset and DUT
  // ==========================================================================
  logic   clk = 1'b0;
  logic   rst_n;
  longint cycle = 0;

  always #5 clk = !clk;

  always_ff @(posedge clk) begin
    cycle <= cycle + 1;
  end

  pa_frame_if frame ();
  pa_axi_if axi ();
  pa_fill_req_if fill_req ();
  pa_fill_done_if fill_done ();
  pa_pref_if pref ();
  pa_rd_if mesh_rd ();
  pa_rd_if layer_rd ();
  pa_rd_if debug_rd ();
  pa_dbg_if hdr_dbg ();

  // The header cache debug port is idle here
  assign hdr_dbg.req_valid  = 1'b0;
  assign hdr_dbg.req_target = DBG_HDR_CACHE;
  assign hdr_dbg.req_addr   = '0;

  eye_cfg_t             cfg;
  logic     [IRQ_W-1:0] evt;
  logic                 cnt_tile_read;
  logic                 cnt_tile_beat;
  logic                 cnt_hdr_read;
  logic                 cnt_tile_error;
  logic                 cnt_hdr_error;
  logic                 cnt_mesh_beat;
  logic                 cnt_layer_beat;

  pa_fill_path u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .frame         (frame.reader),
      .cfg           (cfg),
      .axi           (axi.mgr),
      .fill_req      (fill_req.dst),
      .fill_done     (fill_done.fill),
      .hdr_pref      (pref.hdr),
      .mesh_rd       (mesh_rd.engine),
      .layer_rd      (layer_rd.engine),
      .debug_rd      (debug_rd.engine),
      .hdr_dbg       (hdr_dbg),
      .evt           (evt),
      .cnt_tile_read (cnt_tile_read),
      .cnt_tile_beat (cnt_tile_beat),
      .cnt_hdr_read  (cnt_hdr_read),
      .cnt_tile_error(cnt_tile_error),
      .cnt_hdr_error (cnt_hdr_error),
      .cnt_mesh_beat (cnt_mesh_beat),
      .cnt_layer_beat(cnt_layer_beat)
  );

  assign frame.run            = 1'b1;
  assign frame.frame          = '0;
  assign frame.slices_latched = '0;
  assign frame.coord_slice    = '0;
  assign frame.coord_done     = '0;
  assign pref.tile_valid      = '0;
  assign pref.tile_ready      = '0;
  assign pref.tile_tx         = '0;
  assign pref.tile_ty         = '0;

  // ==========================================================================
  // AXI subordinate model
  // ==========================================================================
  typedef struct {
    logic [AXI_ID_W-1:0]   id;
    logic [AXI_ADDR_W-1:0] addr;
    int                    len;
    int                    beat;
    longint                ready_at;
    int                    err_beat;
    logic [1:0]            err_resp;
  } read_t;

  read_t       reads                 [    $];
  int unsigned lat_min;
  int unsigned lat_max;
  int unsigned tile_lat_min;
  int unsigned tile_lat_max;
  int unsigned ar_rate;
  int unsigned r_rate;
  int unsigned tile_err_rate;
  bit          whole_bursts = 1'b0;
  bit          tile_read_err         [Tiles];
  longint      r_beats = 0;
  longint      r_tile_beats = 0;
  int          tile_inflight;
  int          tile_inflight_max = 0;
  int          all_ids_clocks = 0;
  int          ring_full_clocks = 0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reads.delete();
      axi.rvalid    <= 1'b0;
      axi.arready   <= 1'b0;
      tile_inflight <= 0;
    end else begin
      int tile_delta;
      tile_delta = 0;

      // Address acceptance
      if (axi.arvalid && axi.arready) begin
        read_t rd;
        rd.id   = axi.arid;
        rd.addr = axi.araddr;
        rd.len  = int'(axi.arlen);
        rd.beat = 0;
        if (axi.arid < AXI_ID_W'(HDR_ID_BASE)) begin
          rd.ready_at = cycle + longint'($urandom_range(tile_lat_min, tile_lat_max));
        end else begin
          rd.ready_at = cycle + longint'($urandom_range(lat_min, lat_max));
        end
        rd.err_beat = -1;
        rd.err_resp = AXI_OKAY;
        if (axi.arid < AXI_ID_W'(HDR_ID_BASE)) begin
          int tile;
          tile = int'(axi.araddr - EbBase) / TILE_BYTES;
          tile_delta++;
          if ($urandom_range(0, 999) < tile_err_rate) begin
            rd.err_beat = int'($urandom_range(0, rd.len));
            rd.err_resp = $urandom_range(0, 1) ? AXI_SLVERR : AXI_DECERR;
          end
          tile_read_err[tile] <= rd.err_beat >= 0;
        end else if (axi.arid < AXI_ID_W'(MESH_ID_BASE)) begin
          if (bad_sector(int'(axi.araddr - HdrBase) / SECTOR_BYTES)) begin
            rd.err_beat = 0;
            rd.err_resp = $urandom_range(0, 1) ? AXI_SLVERR : AXI_DECERR;
          end
        end
        reads.push_back(rd);
      end

      // Beat choice: any due read that is the oldest of its ID, picked at
      // random each beat, so IDs reorder and interleave but one ID returns
      // its reads in order
      begin
        int                 due      [$];
        logic [IdCount-1:0] id_older;
        due.delete();
        id_older = '0;
        for (int k = 0; k < reads.size(); k++) begin
          if (reads[k].ready_at <= cycle && !id_older[reads[k].id]) begin
            due.push_back(k);
          end
          id_older[reads[k].id] = 1'b1;
        end
        if (due.size() != 0 && $urandom_range(0, 99) < r_rate) begin
          int                    k;
          logic [AXI_ADDR_W-1:0] beat_addr;
          k = due[$urandom_range(0, due.size()-1)];
          if (whole_bursts) begin
            k = due[0];
            foreach (due[d]) begin
              if (reads[due[d]].beat != 0 || reads[due[d]].ready_at < reads[k].ready_at) begin
                k = due[d];
                if (reads[k].beat != 0) begin
                  break;
                end
              end
            end
          end
          beat_addr = reads[k].addr + AXI_ADDR_W'(AXI_BEAT_BYTES * reads[k].beat);
          axi.rvalid <= 1'b1;
          axi.rid    <= reads[k].id;
          axi.rdata  <= mem_beat(beat_addr);
          axi.rlast  <= reads[k].beat == reads[k].len;
          if (reads[k].id >= AXI_ID_W'(MESH_ID_BASE)) begin
            axi.rresp <= row_resp(beat_addr);
          end else begin
            axi.rresp <= (reads[k].beat == reads[k].err_beat) ?
                reads[k].err_resp : ($urandom_range(0, 3) == 0 ? AXI_EXOKAY : AXI_OKAY);
          end
          if (reads[k].beat == reads[k].len) begin
            if (reads[k].id < AXI_ID_W'(HDR_ID_BASE)) begin
              tile_delta--;
            end
            reads.delete(k);
          end else begin
            reads[k].beat++;
          end
        end else begin
          axi.rvalid <= 1'b0;
        end
      end

      tile_inflight <= tile_inflight + tile_delta;
      if (tile_inflight > tile_inflight_max) begin
        tile_inflight_max <= tile_inflight;
      end
      if (tile_inflight == TILE_IDS) begin
        all_ids_clocks <= all_ids_clocks + 1;
        if (fill_req.valid && !fill_req.ready) begin
          ring_full_clocks <= ring_full_clocks + 1;
        end
      end
      axi.arready <= $urandom_range(0, 99) < ar_rate;
    end
  end

  always_ff @(posedge clk) begin
    if (rst_n && axi.rvalid && axi.rready) begin
      r_beats <= r_beats + 1;
      if (axi.rid < AXI_ID_W'(HDR_ID_BASE)) begin
        r_tile_beats <= r_tile_beats + 1;
      end
    end
  end

  // ==========================================================================
  // Row clients
  // ==========================================================================
  logic        clients_on;
  logic        reuse_on = 1'b0;
  int unsigned client_rate;
  int          mesh_issued;
  int          mesh_completed;
  int          mesh_errors;
  int          mesh_held;
  logic        mesh_waiting;
  logic        mesh_idle;
  int          layer_issued;
  int          layer_completed;
  int          layer_errors;
  int          layer_deepest;
  int unsigned layer_depth;
  logic        layer_idle;
  int          debug_issued;
  int          debug_completed;
  int          debug_errors;
  int          debug_held;
  logic        debug_waiting;
  logic        debug_idle;
  int          passed_waiting = 0;

  tb_rd_client #(
      .NAME     ("mesh"),
      .TAGS     (MESH_IDS),
      .MAX_BEATS(MAX_ROW_BEATS),
      .BASE     (MeshBase)
  ) u_mesh (
      .clk      (clk),
      .rst_n    (rst_n),
      .enable   (clients_on),
      .rate     (client_rate),
      .depth    (1),
      .reuse    (reuse_on),
      .rd       (mesh_rd.client),
      .issued   (mesh_issued),
      .completed(mesh_completed),
      .errors   (mesh_errors),
      .held     (mesh_held),
      .waiting  (mesh_waiting),
      .idle     (mesh_idle)
  );

  tb_rd_client #(
      .NAME     ("layer"),
      .TAGS     (LAYER_IDS),
      .DEPTH    (LayerReads),
      .MAX_BEATS(MAX_ROW_BEATS),
      .BASE     (LayerBase)
  ) u_layer (
      .clk      (clk),
      .rst_n    (rst_n),
      .enable   (clients_on),
      .rate     (client_rate),
      .depth    (layer_depth),
      .reuse    (1'b0),
      .rd       (layer_rd.client),
      .issued   (layer_issued),
      .completed(layer_completed),
      .errors   (layer_errors),
      .deepest  (layer_deepest),
      .held     (),
      .waiting  (),
      .idle     (layer_idle)
  );

  tb_rd_client #(
      .NAME     ("debug"),
      .TAGS     (DEBUG_IDS),
      .MAX_BEATS(1),
      .BASE     (DebugBase)
  ) u_debug (
      .clk      (clk),
      .rst_n    (rst_n),
      .enable   (clients_on),
      .rate     (client_rate),
      .depth    (1),
      .reuse    (reuse_on),
      .rd       (debug_rd.client),
      .issued   (debug_issued),
      .completed(debug_completed),
      .errors   (debug_errors),
      .held     (debug_held),
      .waiting  (debug_waiting),
      .idle     (debug_idle)
  );

  // Grants to other clients while a request waits on its own tag
  always_ff @(posedge clk) begin
    if (rst_n && (mesh_waiting || debug_waiting)) begin
      if (cnt_tile_read || cnt_hdr_read || (layer_rd.req_valid && layer_rd.req_ready) ||
          (!mesh_waiting && mesh_rd.req_valid && mesh_rd.req_ready) ||
          (!debug_waiting && debug_rd.req_valid && debug_rd.req_ready)) begin
        passed_waiting <= passed_waiting + 1;
      end
    end
  end

  // ==========================================================================
  // Header prefetches
  // ==========================================================================
  logic prefetch_on;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pref.hdr_valid <= 1'b0;
    end else if (pref.hdr_valid && !pref.hdr_ready) begin
      pref.hdr_valid <= 1'b1;
    end else if (prefetch_on && $urandom_range(0, 99) < 5) begin
      pref.hdr_valid <= 1'b1;
      pref.hdr_tx    <= TILE_X_W'($urandom_range(0, Cols - 1));
      pref.hdr_ty    <= TILE_Y_W'($urandom_range(0, Rows - 1));
    end else begin
      pref.hdr_valid <= 1'b0;
    end
  end

  // ==========================================================================
  // Directory model: fill requests in ticket order
  // ==========================================================================
  typedef struct {
    int                ticket;
    logic [SLOT_W-1:0] slot;
    int                tile;
  } fill_t;

  fill_t       fills                    [        $];
  bit          in_flight                [    Tiles];
  int          tile_of_slot             [2**SLOT_W];
  bit          written                  [2**SLOT_W];
  int          next_ticket;
  int          fill_budget;
  int          fills_issued;
  int          fills_done;
  int          fill_errors_seen = 0;
  int          sb_errors = 0;
  logic        clear_req = 1'b0;
  logic        preload = 1'b0;
  logic        first_after_reset = 1'b0;
  int          phase_min_row;
  int          phase_rows;
  int unsigned fill_rate;
  int          errors;
  int          window_start = 0;

  function automatic int pick_tile();
    for (int attempt = 0; attempt < 64; attempt++) begin
      int tile;
      int ty;
      int tx;
      ty   = phase_min_row + int'($urandom_range(0, phase_rows - 1));
      tx   = (window_start + int'($urandom_range(0, 15))) % Cols;
      tile = ty * Cols + tx;
      if (!in_flight[tile]) begin
        return tile;
      end
    end
    return -1;
  endfunction

  function automatic bit expect_fail(input int tile);
    return bad_sector(sector_of(tile)) || tile_hdr_err[tile] || tile_read_err[tile] ||
        tile_fmt_err[tile];
  endfunction

  // Requests and completions share one process, which owns the fill queue.
  always_ff @(posedge clk) begin
    if (clear_req) begin
      fills.delete();
      for (int t = 0; t < Tiles; t++) begin
        in_flight[t] <= 1'b0;
      end
      next_ticket  <= 0;
      fills_issued <= 0;
      fills_done   <= 0;
    end
    if (!rst_n) begin
      fill_req.valid <= preload;
      if (preload) begin
        fill_req.data.tx     <= TILE_X_W'(3);
        fill_req.data.ty     <= TILE_Y_W'(2);
        fill_req.data.slot   <= '0;
        fill_req.data.ticket <= '0;
      end
    end else if (!clear_req) begin

      // Requests
      if (fill_req.valid && fill_req.ready) begin
        if (!frame.abort) begin
          fill_t f;
          f.ticket = next_ticket;
          f.slot   = fill_req.data.slot;
          f.tile   = int'(fill_req.data.ty) * Cols + int'(fill_req.data.tx);
          fills.push_back(f);
          in_flight[f.tile]    <= 1'b1;
          tile_of_slot[f.slot] <= f.tile;
          written[f.slot]      <= 1'b0;
          next_ticket          <= next_ticket + 1;
          fills_issued         <= fills_issued + 1;
        end
        fill_req.valid <= 1'b0;
      end else if (!fill_req.valid && fills_issued < fill_budget && $urandom_range(
              0, 99
          ) < fill_rate) begin
        int tile;
        tile = pick_tile();
        if (tile >= 0) begin
          fill_req.valid       <= 1'b1;
          fill_req.data.tx     <= TILE_X_W'(tile % Cols);
          fill_req.data.ty     <= TILE_Y_W'(tile / Cols);
          fill_req.data.slot   <= SLOT_W'(next_ticket);
          fill_req.data.ticket <= TICKET_W'(next_ticket);
          if ($urandom_range(0, 99) < 3) begin
            window_start <= int'($urandom_range(0, Cols - 1));
          end
        end
      end

      // Store writes
      if (fill_done.wr_valid) begin
        int tile;
        bit fail;
        tile = tile_of_slot[fill_done.wr_slot];
        fail = expect_fail(tile);
        written[fill_done.wr_slot] <= 1'b1;
        for (int p = 0; p < TILE_PIX; p++) begin
          logic [PIX_W-1:0] got;
          logic [PIX_W-1:0] want;
          for (int c = 0; c < NUM_CH; c++) begin
            got[c*CH_W+:CH_W] = fill_done.wr_data[c][p/TILE_DIM][p%TILE_DIM];
          end
          want = fail ? fallback : tile_pix[tile][p];
          if (got !== want) begin
            $error("tb_axi_fill: tile (%0d, %0d) pixel %0d got %08h expected %08h", tile % Cols,
                   tile / Cols, p, got, want);
            sb_errors <= sb_errors + 1;
            break;
          end
        end
      end

      // Completions in ticket order
      if (fill_done.done_valid) begin
        if (fills.size() == 0) begin
          $error("tb_axi_fill: completion with no fill outstanding");
          sb_errors <= sb_errors + 1;
        end else begin
          fill_t f;
          bit    fail;
          f    = fills.pop_front();
          fail = expect_fail(f.tile);
          if (fill_done.done_ticket != TICKET_W'(f.ticket) || fill_done.done_slot != f.slot
              || fill_done.done_err != fail || !written[f.slot]) begin
            $error(
                "tb_axi_fill: done ticket %0d slot %0d err %0b, expected %0d %0d %0b (written %0b)",
                fill_done.done_ticket, fill_done.done_slot, fill_done.done_err, f.ticket, f.slot,
                fail, written[f.slot]);
            sb_errors <= sb_errors + 1;
          end
          if (fail) begin
            fill_errors_seen <= fill_errors_seen + 1;
          end
          in_flight[f.tile] <= 1'b0;
          fills_done        <= fills_done + 1;
        end
      end
      if (frame.abort && (fill_done.wr_valid || fill_done.done_valid)) begin
        $error("tb_axi_fill: fill output during abort");
        sb_errors <= sb_errors + 1;
      end
    end
  end

  // A request taken in the first clock after reset
  logic rst_q;

  always_ff @(posedge clk) begin
    rst_q <= rst_n;
    if (rst_n && !rst_q && preload) begin
      first_after_reset <= fill_req.valid && fill_req.ready;
    end
  end

  // ==========================================================================
  // Phase control
  // ==========================================================================
  task automatic set_phase(input int min_row, input int rows, input int unsigned lmin,
                           input int unsigned lmax, input int unsigned ar, input int unsigned r,
                           input int unsigned terr, input int unsigned frate, input bit clients);
    phase_min_row = min_row;
    phase_rows    = rows;
    lat_min       = lmin;
    lat_max       = lmax;
    tile_lat_min  = lmin;
    tile_lat_max  = lmax;
    ar_rate       = ar;
    r_rate        = r;
    tile_err_rate = terr;
    fill_rate     = frate;
    clients_on    = clients;
    prefetch_on   = clients;
  endtask

  task automatic wait_fills(input int count, input string what);
    longint start;
    start = cycle;
    while (fills_done < count) begin
      @(posedge clk);
      if (cycle - start > Watchdog) begin
        $fatal(1, "tb_axi_fill: watchdog in %s, %0d of %0d fills done", what, fills_done, count);
      end
    end
  endtask

  task automatic wait_quiet(input string what);
    longint start;
    start    = cycle;
    clients_on  = 1'b0;
    prefetch_on = 1'b0;
    while (!(mesh_idle && layer_idle && debug_idle && !frame.rd_busy && !fill_req.valid)) begin
      @(posedge clk);
      if (cycle - start > Watchdog) begin
        $fatal(1, "tb_axi_fill: watchdog waiting for idle in %s", what);
      end
    end
    repeat (20) @(posedge clk);
  endtask

  task automatic clear_fills();
    clear_req <= 1'b1;
    @(posedge clk);
    clear_req <= 1'b0;
    @(posedge clk);
  endtask

  task automatic pulse_flush();
    @(posedge clk);
    frame.flush <= 1'b1;
    @(posedge clk);
    frame.flush <= 1'b0;
  endtask

  // The port rate with a tile window of 4,000 fills after 1,000 of warm-up.
  task automatic measure_rate(input int unsigned lmin, input int unsigned lmax, input string label,
                              output real total);
    longint start_cycle;
    longint start_beats;
    longint start_tile_beats;
    real    tile;
    set_phase(0, RawRows, lmin, lmax, 100, 100, 0, 100, 1'b1);
    whole_bursts      = 1'b1;
    client_rate       = 2;
    tile_inflight_max = 0;
    fill_budget       = fills_issued + 6000;
    wait_fills(fills_done + 1000, "rate warm-up");
    start_cycle      = cycle;
    start_beats      = r_beats;
    start_tile_beats = r_tile_beats;
    wait_fills(fills_done + 4000, "rate window");
    total = real'(r_beats - start_beats) / real'(cycle - start_cycle);
    tile  = real'(r_tile_beats - start_tile_beats) / real'(cycle - start_cycle);
    $display(
        "tb_axi_fill: rate at latency %s: %0.3f R beats per clock (%0.3f tile beats), %0d tile reads in flight at most",
        label, total, tile, tile_inflight_max);
    wait_fills(fills_issued, "rate drain");
    wait_quiet("rate");
    whole_bursts = 1'b0;
  endtask

  string path;
  int    status;
  real   beats_per_clock;
  int    first_fill_after_reset;

  initial begin
    if (!$value$plusargs("image=%s", path)) begin
      if (!$value$plusargs("unit_dir=%s", path)) begin
        path = "build/unit/axi_fill";
      end
      path = {path, "/image.txt"};
    end
    status = $system(
        $sformatf(
            "/usr/bin/python3 dv/unit/decomp/tile_vectors.py %s 11 image %0d %0d %0d",
            path,
            Cols,
            Rows,
            RawRows
        )
    );
    if (status != 0) begin
      $fatal(1, "tb_axi_fill: image generator failed with %0d", status);
    end
    load_image(path);

    cfg                = '0;
    cfg.eb_base        = EbBase;
    cfg.hdr_base       = HdrBase;
    cfg.src_w          = SRC_DIM_W'(Cols * TILE_DIM);
    cfg.src_h          = SRC_DIM_W'(Rows * TILE_DIM);
    cfg.fallback_color = rgb_t'(fallback);

    errors             = 0;
    fill_budget        = 0;
    client_rate        = 20;
    frame.flush        = 1'b0;
    frame.abort        = 1'b0;
    rst_n              = 1'b0;
    clear_fills();
    set_phase(0, Rows, 8, 200, 70, 80, 50, 80, 1'b1);
    layer_depth = 1;
    repeat (10) @(posedge clk);
    rst_n <= 1'b1;

    // ------------------------------------------------------------------------
    // Mixed traffic with errors, reordering and backpressure
    // ------------------------------------------------------------------------
    fill_budget = 3000;
    wait_fills(3000, "mixed");
    wait_quiet("mixed");
    $display("tb_axi_fill: mixed: %0d fills, %0d failed, %0d/%0d/%0d mesh/layer/debug reads",
             fills_done, fill_errors_seen, mesh_completed, layer_completed, debug_completed);

    // ------------------------------------------------------------------------
    // Sustained rate: raw tiles with layer reads, at two latency ranges
    // ------------------------------------------------------------------------
    measure_rate(48, 100, "150-310 ns", beats_per_clock);
    if (beats_per_clock < 0.95) begin
      $error("tb_axi_fill: sustained rate %0.3f below 0.95 beats per clock", beats_per_clock);
      errors++;
    end
    measure_rate(48, 320, "150 ns-1 us", beats_per_clock);

    // ------------------------------------------------------------------------
    // Every tile ID in flight at once. Tile reads take 2,000 to 2,400 clocks
    // and headers at most 40, so the ring fills and holds every ID.
    // ------------------------------------------------------------------------
    set_phase(0, RawRows, 8, 40, 100, 100, 0, 100, 1'b1);
    tile_lat_min      = 2000;
    tile_lat_max      = 2400;
    client_rate       = 20;
    tile_inflight_max = 0;
    all_ids_clocks    = 0;
    ring_full_clocks  = 0;
    fill_budget       = fills_issued + 3 * TILE_IDS;
    wait_fills(fills_done + 3 * TILE_IDS, "all IDs, directed");
    wait_quiet("all IDs, directed");
    $display(
        "tb_axi_fill: all IDs, directed: %0d tile reads in flight at most, all in flight for %0d clocks",
        tile_inflight_max, all_ids_clocks);
    $display("tb_axi_fill: all IDs, directed: a fill request refused in %0d of those clocks",
             ring_full_clocks);
    if (tile_inflight_max != TILE_IDS || ring_full_clocks == 0) begin
      $error("tb_axi_fill: at most %0d tile reads in flight behind a full ring, expected %0d",
             tile_inflight_max, TILE_IDS);
      errors++;
    end

    // ------------------------------------------------------------------------
    // Tile IDs in flight under random latency, reported only
    // ------------------------------------------------------------------------
    set_phase(0, RawRows, 600, 700, 100, 100, 0, 100, 1'b1);
    client_rate       = 20;
    tile_inflight_max = 0;
    fill_budget       = fills_issued + 200;
    wait_fills(fills_done + 200, "all IDs, random");
    wait_quiet("all IDs, random");
    $display(
        "tb_axi_fill: all IDs, random: %0d tile reads in flight at most at latency 600-700 clocks",
        tile_inflight_max);

    // ------------------------------------------------------------------------
    // Abort in mid-traffic, then flush and restart at ticket 0
    // ------------------------------------------------------------------------
    set_phase(0, Rows, 8, 300, 60, 70, 50, 90, 1'b1);
    client_rate = 20;
    fill_budget = fills_issued + 100000;
    wait_fills(fills_done + 300, "pre-abort");
    frame.abort <= 1'b1;
    repeat (50) @(posedge clk);
    fill_budget = fills_issued;
    wait_quiet("abort");
    clear_fills();
    frame.flush <= 1'b1;
    @(posedge clk);
    frame.flush <= 1'b0;
    frame.abort <= 1'b0;
    @(posedge clk);
    set_phase(0, Rows, 8, 200, 70, 80, 50, 80, 1'b1);
    fill_budget = 500;
    wait_fills(500, "after abort");
    wait_quiet("after abort");
    $display("tb_axi_fill: abort: restarted at ticket 0, 500 fills after the flush");

    // ------------------------------------------------------------------------
    // Reset in mid-traffic, with requests in the first clock after it
    // ------------------------------------------------------------------------
    client_rate = 20;
    clients_on  = 1'b1;
    fill_budget = fills_issued + 100000;
    wait_fills(fills_done + 200, "pre-reset");
    rst_n   <= 1'b0;
    preload <= 1'b1;
    repeat (4) @(posedge clk);
    clear_fills();
    fill_budget = 300;
    fill_rate   = 100;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    @(posedge clk);
    preload <= 1'b0;
    first_fill_after_reset = int'(first_after_reset);
    if (!first_after_reset) begin
      $error("tb_axi_fill: fill request not taken in the first clock after reset");
      errors++;
    end
    wait_fills(300, "after reset");
    wait_quiet("after reset");
    $display("tb_axi_fill: reset: 300 fills after reset, first request taken in clock 1: %0d",
             first_fill_after_reset);

    // ------------------------------------------------------------------------
    // Mixed traffic with up to 16 reads in flight on each layer ID
    // ------------------------------------------------------------------------
    set_phase(0, Rows, 8, 300, 70, 80, 50, 80, 1'b1);
    client_rate = 30;
    layer_depth = LayerReads;
    fill_budget = fills_issued + 1000;
    wait_fills(fills_done + 1000, "layer depth");
    wait_quiet("layer depth");
    $display("tb_axi_fill: layer depth: %0d layer reads completed, %0d in flight on one ID at most",
             layer_completed, layer_deepest);
    if (layer_deepest < 2) begin
      $error("tb_axi_fill: no layer ID carried more than one read");
      errors++;
    end

    // ------------------------------------------------------------------------
    // Mesh and debug tags presented while their reads are outstanding
    // ------------------------------------------------------------------------
    set_phase(0, Rows, 20, 300, 70, 80, 20, 60, 1'b1);
    client_rate = 50;
    layer_depth = 4;
    reuse_on    = 1'b1;
    fill_budget = fills_issued + 1000;
    wait_fills(fills_done + 1000, "busy tags");
    wait_quiet("busy tags");
    reuse_on = 1'b0;
    $display(
        "tb_axi_fill: busy tags: %0d mesh and %0d debug requests held, others granted in %0d clocks",
        mesh_held, debug_held, passed_waiting);
    if (mesh_held < 10 || debug_held < 10 || passed_waiting == 0) begin
      $error("tb_axi_fill: too few requests waited on an outstanding tag");
      errors++;
    end

    // ------------------------------------------------------------------------
    // Flush in the first clock without busy, row clients still requesting
    // ------------------------------------------------------------------------
    // The frame controller flushes in the first clock in which the engine
    // reports no read, so a request offered in that clock must hold it back.
    // The fill-path checker fails a flush in a clock with a grant or an open
    // read.
    begin
      int flushes;
      flushes = 0;
      set_phase(0, Rows, 20, 60, 100, 100, 0, 100, 1'b1);
      prefetch_on = 1'b0;
      client_rate = 5;
      layer_depth = 1;
      fill_budget = fills_issued;
      repeat (50000) begin
        @(negedge clk);
        if (!frame.rd_busy) begin
          flushes++;
          frame.flush <= 1'b1;
          @(posedge clk);
          frame.flush <= 1'b0;
        end
      end
      wait_quiet("flush when idle");
      $display("tb_axi_fill: flush when idle: %0d flushes among client requests", flushes);
      if (flushes < 100) begin
        $error("tb_axi_fill: only %0d flushes in the flush phase", flushes);
        errors++;
      end
    end

    errors += sb_errors;
    if (mesh_errors + layer_errors + debug_errors != 0) begin
      $error("tb_axi_fill: %0d row client errors", mesh_errors + layer_errors + debug_errors);
      errors++;
    end
    if (reads.size() != 0) begin
      $error("tb_axi_fill: %0d reads left in the memory model", reads.size());
      errors++;
    end
    if (errors == 0) begin
      $display("tb_axi_fill: PASS");
    end else begin
      $fatal(1, "tb_axi_fill: FAIL with %0d errors", errors);
    end
    $finish;
  end

endmodule
