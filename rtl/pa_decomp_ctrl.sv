// ============================================================================
// pa_decomp_ctrl.sv : beat fetch, header and field parse and decode step of
// the tile decoder
// ============================================================================

module pa_decomp_ctrl
  import pa_pkg::*;
#(
    localparam int unsigned BEAT_W   = $clog2(SECTORS_PER_TILE),
    localparam int unsigned ROW_W    = $clog2(TILE_DIM),
    localparam int unsigned OFFSET_W = $clog2(TILE_BYTES),
    localparam int unsigned SUM_W    = $clog2(NUM_CH * BPR_WIDTH_MAX + 1)
) (
    input  logic                                     clk,
    input  logic                                     rst_n,
    input  logic                                     flush,
    input  logic                                     abort,

    // ========================================================================
    // Fill ring head and beat read
    // ========================================================================
    input  logic                                     head_valid,
    input  tile_hdr_t                                head_hdr,
    input  logic                                     head_hdr_err,
    input  logic                                     head_rd_err,
    input  logic       [        SLOT_W-1:0]          head_slot,
    output logic                                     head_pop,
    output logic                                     rd_en,
    output logic       [        BEAT_W-1:0]          rd_beat,
    input  logic       [BPR_FIELD_BITS-1:0]          rd_fields,

    // ========================================================================
    // Beat landing in the tile buffers
    // ========================================================================
    output logic                                     land_valid,
    output logic                                     land_sel,
    output logic       [        BEAT_W-1:0]          land_beat,

    // ========================================================================
    // Decode step
    // ========================================================================
    output logic                                     d_sel,
    output logic       [         ROW_W-1:0]          d_row,
    output logic       [      OFFSET_W-1:0]          d_offset,
    output logic                                     d_go,
    output logic                                     d_last,
    output logic                                     d_single,
    output logic                                     d_raw,
    output logic                                     d_fail,
    output logic                                     d_hdr_fail,
    output logic                                     d_fmt_fail,
    output logic       [        SLOT_W-1:0]          d_slot,
    output logic       [         SUM_W-1:0]          d_sum,
    output logic       [        NUM_CH-1:0][    3:0] d_width,
    output logic       [        NUM_CH-1:0][CH_W-1:0] d_base
);

  localparam int unsigned Buffers = 2;
  localparam int unsigned BeatWidth = BEAT_W;
  localparam int unsigned LandedWidth = $clog2(SECTORS_PER_TILE + 1);
  localparam int unsigned RowWidth = ROW_W;
  localparam int unsigned FieldBytes = BPR_FIELD_BITS / 8;
  localparam int unsigned OffsetWidth = OFFSET_W;
  localparam int unsigned WidthBits = 4;
  localparam int unsigned SumWidth = SUM_W;
  localparam int unsigned BeatShift = $clog2(AXI_BEAT_BYTES);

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

  // ==========================================================================
  // Buffer state
  // ==========================================================================
  logic        [    Buffers-1:0] buf_busy;
  logic        [LandedWidth-1:0] buf_landed  [Buffers];
  buf_meta_t                     buf_meta    [Buffers];
  bpr_fields_t                   buf_fields  [Buffers];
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
  assign head_fail = head_hdr_err || head_rd_err;
  assign f_start       = !flush && !abort && (f_beat == '0) && head_valid
      && (!buf_busy[f_sel] || release_buf[f_sel]);
  assign f_active = f_start || (!flush && !abort && f_beat != '0);
  assign f_read = f_active && !head_fail;
  assign f_pop = f_active && (head_fail || f_beat == head_hdr.sectors_m1);

  assign rd_en = f_read;
  assign rd_beat = f_beat;
  assign head_pop = f_pop;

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
  // Beat landing and field parse
  // ==========================================================================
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
      land_fields.base[c]  = rd_fields[c*(CH_W+WidthBits)+:CH_W];
      land_fields.width[c] = rd_fields[c*(CH_W+WidthBits)+CH_W+:WidthBits];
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
  buf_meta_t                     d_meta;
  bpr_fields_t                   d_fields;
  logic        [LandedWidth-1:0] d_landed;
  logic        [  OffsetWidth:0] d_row_end;
  logic                          d_ready;
  logic                          d_all_landed;

  assign d_meta       = buf_meta[d_sel];
  assign d_fields     = buf_fields[d_sel];
  assign d_landed     = buf_landed[d_sel];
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

  assign d_raw      = d_meta.mode == MODE_RAW;
  assign d_fail     = d_meta.fail;
  assign d_hdr_fail = d_meta.hdr_fail;
  assign d_slot     = d_meta.slot;
  assign d_sum      = d_fields.sum;
  assign d_width    = d_fields.width;
  assign d_base     = d_fields.base;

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
          mode: head_hdr.mode,
          sectors_m1: head_hdr.sectors_m1,
          fail: head_fail,
          hdr_fail: head_hdr_err,
          slot: head_slot
      };
    end
    if (land_valid && (land_beat == '0)) begin
      buf_fields[land_sel] <= land_fields;
    end
  end

  // verilator lint_off UNUSEDSIGNAL
  // A row end is compared at beat granularity, the reserved header bits
  // were checked by the header cache, and the fields leave the top bits of
  // their 48 unused.
  logic unused_bits;
  assign unused_bits = ^{d_row_end[BeatShift-1:0], head_hdr.reserved,
                         rd_fields[BPR_FIELD_BITS-1:NUM_CH*(CH_W+WidthBits)]};
  // verilator lint_on UNUSEDSIGNAL

endmodule
