// ============================================================================
// tb_decomp.sv : tile decoder against encoded vectors
// ============================================================================

module tb_decomp;
  import pa_pkg::*;

  localparam int unsigned MaxTiles = 2048;
  localparam int unsigned MaxBatches = 16;
  localparam int unsigned Watchdog = 200_000;
  localparam int unsigned AbortAfter = 40;

  // ==========================================================================
  // Vectors
  // ==========================================================================
  logic  [AXI_DATA_W-1:0] beats       [  MaxTiles] [SECTORS_PER_TILE];
  logic  [     PIX_W-1:0] expect_pix  [  MaxTiles] [        TILE_PIX];
  logic  [           7:0] vec_hdr     [  MaxTiles];
  logic                   vec_hdr_err [  MaxTiles];
  logic                   vec_rd_err  [  MaxTiles];
  logic                   vec_fail    [  MaxTiles];
  logic                   vec_hfail   [  MaxTiles];
  logic                   vec_fmt     [  MaxTiles];
  int                     vec_batch   [  MaxTiles];
  string                  batch_name  [MaxBatches];
  int                     batch_first [MaxBatches];
  int                     batch_count [MaxBatches];
  int                     tile_total;
  int                     batch_total;
  logic  [     PIX_W-1:0] fallback;

  task automatic load_vectors(input string path);
    int    fd;
    string tag;
    int    code;
    int    count;
    logic [31:0] word;
    int    hdr;
    int    flags[5];
    fd = $fopen(path, "r");
    if (fd == 0) begin
      $fatal(1, "tb_decomp: cannot open %s", path);
    end
    tile_total  = 0;
    batch_total = 0;
    forever begin
      code = $fscanf(fd, "%s", tag);
      if (code != 1) begin
        $fatal(1, "tb_decomp: vector file ends without E");
      end
      if (tag == "E") begin
        break;
      end else if (tag == "F") begin
        code = $fscanf(fd, "%h", word);
        fallback = word[PIX_W-1:0];
      end else if (tag == "B") begin
        code = $fscanf(fd, "%s %d", batch_name[batch_total], count);
        batch_first[batch_total] = tile_total;
        batch_count[batch_total] = count;
        batch_total++;
      end else if (tag == "T") begin
        code =
            $fscanf(fd, "%h %d %d %d %d %d", hdr, flags[0], flags[1], flags[2], flags[3], flags[4]);
        if (code != 6) begin
          $fatal(1, "tb_decomp: bad tile line %0d", tile_total);
        end
        vec_hdr[tile_total]     = 8'(hdr);
        vec_hdr_err[tile_total] = flags[0] != 0;
        vec_rd_err[tile_total]  = flags[1] != 0;
        vec_fail[tile_total]    = flags[2] != 0;
        vec_hfail[tile_total]   = flags[3] != 0;
        vec_fmt[tile_total]     = flags[4] != 0;
        vec_batch[tile_total]   = batch_total - 1;
        for (int b = 0; b < SECTORS_PER_TILE; b++) begin
          code = $fscanf(fd, "%h", beats[tile_total][b]);
        end
        for (int p = 0; p < TILE_PIX; p++) begin
          code = $fscanf(fd, "%h", word);
          expect_pix[tile_total][p] = word[PIX_W-1:0];
        end
        tile_total++;
      end else begin
        $fatal(1, "tb_decomp: unknown tag %s", tag);
      end
    end
    $fclose(fd);
  endtask

  // ==========================================================================
  // Clock, reset and DUT
  // ==========================================================================
  logic clk = 1'b0;
  logic rst_n;
  logic flush;
  logic abort;

  always #5 clk = !clk;

  pa_ring_if ring ();
  pa_fill_done_if done ();

  logic cnt_hdr_error;
  logic evt_hdr_err;

  pa_decomp u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .flush         (flush),
      .abort         (abort),
      .fallback_color(rgb_t'(fallback)),
      .ring          (ring.dec),
      .done          (done.fill),
      .cnt_hdr_error (cnt_hdr_error),
      .evt_hdr_err   (evt_hdr_err)
  );

  // ==========================================================================
  // Ring model
  // ==========================================================================
  int   next_head;
  int   feed_limit;
  bit   gaps;
  logic gap;

  always_ff @(posedge clk) begin
    gap <= gaps && ($urandom_range(0, 99) < 30);
  end

  // A head once offered stays until it is popped, as in the fill ring.
  logic shown;

  always_ff @(posedge clk) begin
    shown <= ring.head_valid && !ring.head_pop && !flush;
  end

  assign ring.head_valid   = rst_n && !abort && (next_head < feed_limit) && (!gap || shown);
  assign ring.head_hdr     = tile_hdr_t'(vec_hdr[next_head]);
  assign ring.head_hdr_err = vec_hdr_err[next_head];
  assign ring.head_rd_err  = vec_rd_err[next_head];
  assign ring.head_slot    = SLOT_W'(next_head);

  always_ff @(posedge clk) begin
    if (ring.rd_en) begin
      ring.rd_data <= beats[next_head][ring.rd_beat];
    end
    if (ring.head_pop) begin
      next_head <= next_head + 1;
    end
  end

  // ==========================================================================
  // Scoreboard
  // ==========================================================================
  int     expect_tile;
  int     expect_write;
  int     expect_ticket;
  int     errors;
  int     done_count;
  int     write_count;
  int     hdr_cnt_seen;
  int     hdr_cnt_expected;
  int     fmt_evt_seen;
  int     fmt_evt_expected;
  bit     in_abort;
  longint cycle;
  longint first_done       [MaxBatches];
  longint last_done        [MaxBatches];
  int     max_gap          [MaxBatches];
  longint prev_done;

  always_ff @(posedge clk) begin
    cycle <= cycle + 1;
  end

  always_ff @(posedge clk) begin
    if (rst_n && !in_abort) begin
      if (done.wr_valid) begin
        write_count  <= write_count + 1;
        expect_write <= expect_write + 1;
        if (done.wr_slot != SLOT_W'(expect_write)) begin
          $error("tb_decomp: write for slot %0d, expected tile %0d", done.wr_slot, expect_write);
          errors <= errors + 1;
        end
        for (int p = 0; p < TILE_PIX; p++) begin
          logic [PIX_W-1:0] got;
          for (int c = 0; c < NUM_CH; c++) begin
            got[c*CH_W+:CH_W] = done.wr_data[c][p/TILE_DIM][p%TILE_DIM];
          end
          if (got !== expect_pix[expect_write][p]) begin
            $error("tb_decomp: tile %0d (%s) pixel %0d got %08h expected %08h", expect_write,
                   batch_name[vec_batch[expect_write]], p, got, expect_pix[expect_write][p]);
            errors <= errors + 1;
            break;
          end
        end
      end
      if (done.done_valid) begin
        done_count <= done_count + 1;
        if (done.done_ticket != TICKET_W'(expect_ticket) || done.done_slot != SLOT_W'(expect_tile)
            || done.done_err != vec_fail[expect_tile]) begin
          $error("tb_decomp: done ticket %0d slot %0d err %0b, expected %0d %0d %0b",
                 done.done_ticket, done.done_slot, done.done_err, expect_ticket, expect_tile,
                 vec_fail[expect_tile]);
          errors <= errors + 1;
        end
        if (vec_hfail[expect_tile]) begin
          hdr_cnt_expected <= hdr_cnt_expected + 1;
        end
        if (vec_fmt[expect_tile]) begin
          fmt_evt_expected <= fmt_evt_expected + 1;
        end
        if (first_done[vec_batch[expect_tile]] < 0) begin
          first_done[vec_batch[expect_tile]] <= cycle;
        end
        last_done[vec_batch[expect_tile]] <= cycle;
        if (prev_done >= 0 && vec_batch[expect_tile] == vec_batch[expect_tile-1]
            && int'(cycle - prev_done) > max_gap[vec_batch[expect_tile]]) begin
          max_gap[vec_batch[expect_tile]] <= int'(cycle - prev_done);
        end
        prev_done     <= cycle;
        expect_tile   <= expect_tile + 1;
        expect_ticket <= expect_ticket + 1;
      end
      if (cnt_hdr_error) begin
        hdr_cnt_seen <= hdr_cnt_seen + 1;
      end
      if (evt_hdr_err) begin
        fmt_evt_seen <= fmt_evt_seen + 1;
      end
    end
    if (in_abort && (done.wr_valid || done.done_valid)) begin
      $error("tb_decomp: store write or completion during abort");
      errors <= errors + 1;
    end
  end

  // ==========================================================================
  // Stimulus
  // ==========================================================================
  task automatic wait_done(input int count);
    int start;
    start = int'(cycle);
    while (done_count < count) begin
      @(posedge clk);
      if (int'(cycle) - start > Watchdog) begin
        $fatal(1, "tb_decomp: watchdog, %0d of %0d tiles done", done_count, count);
      end
    end
  endtask

  string path;
  int    status;
  int    abort_tile;

  initial begin
    if (!$value$plusargs("vectors=%s", path)) begin
      path = "build/unit/decomp/tiles.txt";
    end
    status = $system({"/usr/bin/python3 dv/unit/decomp/tile_vectors.py ", path, " 7"});
    if (status != 0) begin
      $fatal(1, "tb_decomp: vector generator failed with %0d", status);
    end
    load_vectors(path);
    $display("tb_decomp: %0d tiles in %0d batches", tile_total, batch_total);

    for (int b = 0; b < MaxBatches; b++) begin
      first_done[b] = -1;
      last_done[b]  = -1;
      max_gap[b]    = 0;
    end
    prev_done        = -1;
    errors           = 0;
    done_count       = 0;
    write_count      = 0;
    hdr_cnt_seen     = 0;
    hdr_cnt_expected = 0;
    fmt_evt_seen     = 0;
    fmt_evt_expected = 0;
    expect_tile      = 0;
    expect_write     = 0;
    expect_ticket    = 0;
    next_head        = 0;
    cycle            = 0;
    in_abort         = 0;
    gaps             = 0;
    feed_limit       = 0;
    flush            = 1'b0;
    abort            = 1'b0;
    rst_n            = 1'b0;
    repeat (8) @(posedge clk);
    rst_n <= 1'b1;

    // Rate pass: the ring always has a complete head
    feed_limit = tile_total;
    wait_done(tile_total);
    repeat (10) @(posedge clk);

    for (int b = 0; b < batch_total; b++) begin
      real per_tile;
      per_tile = real'(last_done[b] - first_done[b]) / real'(batch_count[b] - 1);
      $display("tb_decomp: rate %-10s %4d tiles  %5.2f clocks per tile  worst gap %0d",
               batch_name[b], batch_count[b], per_tile, max_gap[b]);
      if (per_tile > 8.0) begin
        $error("tb_decomp: batch %s slower than 8 clocks per tile", batch_name[b]);
        errors++;
      end
    end

    // Bubble pass: head withheld at random, then an abort and a flush
    feed_limit = 0;
    @(posedge clk);
    flush <= 1'b1;
    gaps          = 1;
    next_head     = 0;
    expect_tile   = 0;
    expect_write  = 0;
    expect_ticket = 0;
    done_count    = 0;
    abort_tile    = AbortAfter;
    @(posedge clk);
    flush <= 1'b0;
    feed_limit = tile_total;
    wait_done(abort_tile);
    abort    <= 1'b1;
    in_abort <= 1;
    repeat (30) @(posedge clk);
    feed_limit = 0;
    flush <= 1'b1;
    @(posedge clk);
    flush <= 1'b0;
    abort <= 1'b0;
    next_head     = abort_tile + 8;
    expect_tile   = abort_tile + 8;
    expect_write  = abort_tile + 8;
    expect_ticket = 0;
    done_count    = 0;
    in_abort <= 0;
    @(posedge clk);
    feed_limit = tile_total;
    wait_done(tile_total - abort_tile - 8);
    repeat (10) @(posedge clk);

    if (hdr_cnt_seen != hdr_cnt_expected) begin
      $error("tb_decomp: %0d header-error pulses, expected %0d", hdr_cnt_seen, hdr_cnt_expected);
      errors++;
    end
    if (fmt_evt_seen != fmt_evt_expected) begin
      $error("tb_decomp: %0d payload-error events, expected %0d", fmt_evt_seen, fmt_evt_expected);
      errors++;
    end
    $display("tb_decomp: %0d store writes checked, %0d header-error tiles", write_count,
             hdr_cnt_seen);
    if (errors == 0) begin
      $display("tb_decomp: PASS");
    end else begin
      $fatal(1, "tb_decomp: FAIL with %0d errors", errors);
    end
    $finish;
  end

endmodule
