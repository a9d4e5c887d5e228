// ============================================================================
// pa_decomp.sv : tile decoder for constant, residual and raw tiles
// ============================================================================

module pa_decomp
  import pa_pkg::*;
(
    input  logic                clk,
    input  logic                rst_n,
    input  logic                flush,
    input  logic                abort,
    input  rgb_t                fallback_color,
           pa_ring_if.dec       ring,
           pa_fill_done_if.fill done,
    output logic                cnt_hdr_error,
    output logic                evt_hdr_err
);

  localparam int unsigned Buffers = 2;
  localparam int unsigned BeatWidth = $clog2(SECTORS_PER_TILE);
  localparam int unsigned LandedWidth = $clog2(SECTORS_PER_TILE + 1);
  localparam int unsigned RowWidth = $clog2(TILE_DIM);
  localparam int unsigned TileBits = TILE_BYTES * 8;
  localparam int unsigned FieldBytes = BPR_FIELD_BITS / 8;
  localparam int unsigned WindowBits = TILE_DIM * NUM_CH * BPR_WIDTH_MAX;
  localparam int unsigned OffsetWidth = $clog2(TILE_BYTES);
  localparam int unsigned WidthBits = 4;
  localparam int unsigned SumWidth = $clog2(NUM_CH * BPR_WIDTH_MAX + 1);
  localparam int unsigned BitPosWidth = $clog2(WindowBits);
  localparam int unsigned BeatShift = $clog2(AXI_BEAT_BYTES);
  localparam int unsigned WordBits = 32;

  typedef struct packed {
    tile_mode_e        mode;
    logic [2:0]        sectors_m1;
    logic              fail;
    logic              hdr_fail;
    logic [SLOT_W-1:0] slot;
  } buf_meta_t;

  // Base-plus-residual fields of one tile
  typedef struct packed {
    logic                             fmt_err;
    logic [SumWidth-1:0]              sum;
    logic [NUM_CH-1:0][WidthBits-1:0] width;
    logic [NUM_CH-1:0][CH_W-1:0]      base;
  } bpr_fields_t;

  typedef logic [NUM_CH-1:0][TILE_DIM-1:0][CH_W-1:0] row_t;

  // ==========================================================================
  // Tile buffers
  // ==========================================================================
  logic        [    Buffers-1:0] buf_busy;
  logic        [LandedWidth-1:0] buf_landed  [Buffers];
  buf_meta_t                     buf_meta    [Buffers];
  bpr_fields_t                   buf_fields  [Buffers];
  logic        [   TileBits-1:0] buf_data    [Buffers];
  logic        [    Buffers-1:0] release_buf;

  // ==========================================================================
  // Beat fetch
  // ==========================================================================
  logic                          f_sel;
  logic        [  BeatWidth-1:0] f_beat;
  logic                          head_fail;
  logic                          f_start;
  logic                          f_active;
  logic                          f_read;
  logic                          f_pop;

  // A buffer can take a new tile in the clock of its last decode step,
  // because the first beat lands one clock after it is read.
  assign head_fail = ring.head_hdr_err || ring.head_rd_err;
  assign f_start       = !flush && !abort && (f_beat == '0) && ring.head_valid
      && (!buf_busy[f_sel] || release_buf[f_sel]);
  assign f_active = f_start || (!flush && !abort && f_beat != '0);
  assign f_read = f_active && !head_fail;
  assign f_pop = f_active && (head_fail || f_beat == ring.head_hdr.sectors_m1);

  assign ring.rd_en = f_read;
  assign ring.rd_beat = f_beat;
  assign ring.head_pop = f_pop;

  always_ff @(posedge clk) begin
    if (!rst_n || flush || abort) begin
      f_sel  <= 1'b0;
      f_beat <= '0;
    end else if (f_pop) begin
      f_sel  <= !f_sel;
      f_beat <= '0;
    end else if (f_active) begin
      f_beat <= f_beat + 1'b1;
    end
  end

  // ==========================================================================
  // Beat landing
  // ==========================================================================
  logic                        land_valid;
  logic                        land_sel;
  logic        [BeatWidth-1:0] land_beat;
  bpr_fields_t                 land_fields;
  logic        [ SumWidth-1:0] land_sum;
  logic                        land_width_err;
  logic        [          2:0] land_sectors_m1;

  always_ff @(posedge clk) begin
    if (!rst_n || flush || abort) begin
      land_valid <= 1'b0;
    end else begin
      land_valid <= f_read;
    end
  end

  always_ff @(posedge clk) begin
    if (f_read) begin
      land_sel  <= f_sel;
      land_beat <= f_beat;
    end
  end

  // The fields sit in the first beat. The payload must fit in the stored
  // sectors: 48 + 64 S <= 256 N, which for whole sectors is S <= 4 N - 1.
  assign land_sectors_m1 = buf_meta[land_sel].sectors_m1;

  always_comb begin
    land_width_err = 1'b0;
    land_sum       = '0;
    for (int c = 0; c < NUM_CH; c++) begin
      land_fields.base[c]  = ring.rd_data[c*(CH_W+WidthBits)+:CH_W];
      land_fields.width[c] = ring.rd_data[c*(CH_W+WidthBits)+CH_W+:WidthBits];
      land_sum += SumWidth'(land_fields.width[c]);
      if (land_fields.width[c] > WidthBits'(BPR_WIDTH_MAX)) begin
        land_width_err = 1'b1;
      end
    end
    land_fields.sum     = land_sum;
    land_fields.fmt_err = land_width_err || (land_sum > {land_sectors_m1, 2'b11});
  end

  // ==========================================================================
  // Decode step
  // ==========================================================================
  logic                          d_sel;
  logic        [   RowWidth-1:0] d_row;
  logic        [OffsetWidth-1:0] d_offset;
  buf_meta_t                     d_meta;
  bpr_fields_t                   d_fields;
  logic        [LandedWidth-1:0] d_landed;
  logic        [   TileBits-1:0] d_data;
  logic                          d_fmt_fail;
  logic                          d_single;
  logic        [  OffsetWidth:0] d_row_end;
  logic                          d_ready;
  logic                          d_all_landed;
  logic                          d_go;
  logic                          d_last;
  rgb_t                          d_color;
  row_t                          raw_row;
  row_t                          bpr_row;
  logic        [ WindowBits-1:0] window;

  assign d_meta       = buf_meta[d_sel];
  assign d_fields     = buf_fields[d_sel];
  assign d_landed     = buf_landed[d_sel];
  assign d_data       = buf_data[d_sel];
  assign d_fmt_fail   = (d_meta.mode == MODE_BPR) && d_fields.fmt_err;
  assign d_single     = d_meta.fail || d_fmt_fail || (d_meta.mode == MODE_CONST);
  assign d_row_end    = (OffsetWidth + 1)'(d_offset) + (OffsetWidth + 1)'(d_fields.sum) - 1'b1;

  // A row is decoded once every beat that holds it has landed. The last
  // step also waits for unused trailing sectors, so that no beat lands in a
  // buffer after it has been handed back.
  assign d_all_landed = d_landed == LandedWidth'(d_meta.sectors_m1) + 1'b1;

  always_comb begin
    if (d_meta.fail) begin
      d_ready = 1'b1;
    end else if (d_single) begin
      d_ready = d_all_landed;
    end else if (d_row == RowWidth'(TILE_DIM - 1)) begin
      d_ready = d_all_landed;
    end else if (d_meta.mode == MODE_RAW) begin
      d_ready = d_landed > LandedWidth'(d_row);
    end else begin
      d_ready = d_landed > LandedWidth'(d_row_end[OffsetWidth:BeatShift]);
    end
  end

  assign d_go   = buf_busy[d_sel] && d_ready;
  assign d_last = d_go && (d_single || d_row == RowWidth'(TILE_DIM - 1));

  always_comb begin
    release_buf        = '0;
    release_buf[d_sel] = d_last;
  end

  assign d_color = (d_meta.fail || d_fmt_fail) ? fallback_color : rgb_t'(d_data[PIX_W-1:0]);

  // Raw row: one beat, eight pixel words
  always_comb begin
    logic [AXI_DATA_W-1:0] beat;
    beat = d_data[d_row*AXI_DATA_W+:AXI_DATA_W];
    for (int col = 0; col < TILE_DIM; col++) begin
      for (int c = 0; c < NUM_CH; c++) begin
        raw_row[c][col] = beat[col*WordBits+c*CH_W+:CH_W];
      end
    end
  end

  // Residual row: the row starts on a byte boundary, so one byte shift
  // brings it to the bottom of the window.
  assign window = WindowBits'(d_data >> {d_offset, 3'b000});

  always_comb begin
    logic [BitPosWidth-1:0] pixel_pos;
    logic [BitPosWidth-1:0] field_pos;
    logic [       CH_W-1:0] mask;
    logic [       CH_W-1:0] residual;
    for (int col = 0; col < TILE_DIM; col++) begin
      pixel_pos = BitPosWidth'(col) * BitPosWidth'(d_fields.sum);
      field_pos = pixel_pos;
      for (int c = 0; c < NUM_CH; c++) begin
        mask            = (CH_W'(1) << d_fields.width[c]) - 1'b1;
        residual        = CH_W'(window >> field_pos) & mask;
        bpr_row[c][col] = d_fields.base[c] + residual;
        field_pos       = field_pos + BitPosWidth'(d_fields.width[c]);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || flush || abort) begin
      d_sel    <= 1'b0;
      d_row    <= '0;
      d_offset <= OffsetWidth'(FieldBytes);
    end else if (d_last) begin
      d_sel    <= !d_sel;
      d_row    <= '0;
      d_offset <= OffsetWidth'(FieldBytes);
    end else if (d_go) begin
      d_row    <= d_row + 1'b1;
      d_offset <= d_offset + OffsetWidth'(d_fields.sum);
    end
  end

  // ==========================================================================
  // Buffer bookkeeping
  // ==========================================================================
  always_ff @(posedge clk) begin
    if (!rst_n || flush || abort) begin
      buf_busy <= '0;
      for (int b = 0; b < Buffers; b++) begin
        buf_landed[b] <= '0;
      end
    end else begin
      if (d_last) begin
        buf_busy[d_sel] <= 1'b0;
      end
      if (f_start) begin
        buf_busy[f_sel]   <= 1'b1;
        buf_landed[f_sel] <= '0;
      end
      if (land_valid) begin
        buf_landed[land_sel] <= buf_landed[land_sel] + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (f_start) begin
      buf_meta[f_sel] <= '{
          mode: ring.head_hdr.mode,
          sectors_m1: ring.head_hdr.sectors_m1,
          fail: head_fail,
          hdr_fail: ring.head_hdr_err,
          slot: ring.head_slot
      };
    end
    if (land_valid) begin
      buf_data[land_sel][land_beat*AXI_DATA_W+:AXI_DATA_W] <= ring.rd_data;
      if (land_beat == '0) begin
        buf_fields[land_sel] <= land_fields;
      end
    end
  end

  // ==========================================================================
  // Tile register and completion
  // ==========================================================================
  tile_data_t                tile_q;
  logic                      wr_valid;
  logic       [  SLOT_W-1:0] wr_slot;
  logic                      wr_fail;
  logic                      wr_hdr_fail;
  logic                      wr_fmt_fail;
  logic                      done_valid;
  logic       [  SLOT_W-1:0] done_slot;
  logic                      done_fail;
  logic                      done_hdr_fail;
  logic                      done_fmt_fail;
  logic       [TICKET_W-1:0] ticket;

  always_ff @(posedge clk) begin
    if (d_go) begin
      for (int c = 0; c < NUM_CH; c++) begin
        for (int r = 0; r < TILE_DIM; r++) begin
          if (d_single) begin
            for (int col = 0; col < TILE_DIM; col++) begin
              tile_q[c][r][col] <= d_color[c*CH_W+:CH_W];
            end
          end else if (r == int'(d_row)) begin
            tile_q[c][r] <= (d_meta.mode == MODE_RAW) ? raw_row[c] : bpr_row[c];
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || flush || abort) begin
      wr_valid   <= 1'b0;
      done_valid <= 1'b0;
    end else begin
      wr_valid   <= d_last;
      done_valid <= wr_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (d_last) begin
      wr_slot     <= d_meta.slot;
      wr_fail     <= d_meta.fail || d_fmt_fail;
      wr_hdr_fail <= d_meta.hdr_fail || (!d_meta.fail && d_fmt_fail);
      wr_fmt_fail <= !d_meta.fail && d_fmt_fail;
    end
    if (wr_valid) begin
      done_slot     <= wr_slot;
      done_fail     <= wr_fail;
      done_hdr_fail <= wr_hdr_fail;
      done_fmt_fail <= wr_fmt_fail;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      ticket <= '0;
    end else if (done_valid) begin
      ticket <= ticket + 1'b1;
    end
  end

  assign done.wr_valid    = wr_valid && !abort;
  assign done.wr_slot     = wr_slot;
  assign done.wr_data     = tile_q;
  assign done.done_valid  = done_valid && !abort;
  assign done.done_ticket = ticket;
  assign done.done_slot   = done_slot;
  assign done.done_err    = done_fail;

  assign cnt_hdr_error    = done.done_valid && done_hdr_fail;
  assign evt_hdr_err      = done.done_valid && done_fmt_fail;

  // verilator lint_off UNUSEDSIGNAL
  // A row end is compared at beat granularity, and the reserved header bits
  // were checked by the header cache.
  logic unused_bits;
  assign unused_bits = ^{d_row_end[BeatShift-1:0], ring.head_hdr.reserved};
  // verilator lint_on UNUSEDSIGNAL

endmodule
