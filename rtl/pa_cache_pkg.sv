// ============================================================================
// pa_cache_pkg.sv : tile cache records and internal types
// ============================================================================

package pa_cache_pkg;
  import pa_pkg::*;

  // ==========================================================================
  // Slot addressing
  // ==========================================================================
  localparam int unsigned HALF_W = $clog2(CACHE_HALVES);
  localparam int unsigned SET_W = $clog2(CACHE_SETS);
  localparam int unsigned WAY_W = $clog2(CACHE_WAYS);
  localparam int unsigned HALF_ADDR_W = SET_W + WAY_W;
  localparam int unsigned TAG_X_W = TILE_X_W - HALF_W - SET_W;
  localparam int unsigned TAG_W = TAG_X_W + TILE_Y_W;

  typedef logic [HALF_ADDR_W-1:0] half_addr_t;
  typedef logic [SET_W-1:0] set_t;
  typedef logic [WAY_W-1:0] way_t;
  typedef logic [TAG_W-1:0] tag_t;
  typedef logic [TICKET_W-1:0] ticket_t;
  typedef logic [QUAD_SEQ_W-1:0] seq_t;

  // Recent-tile table, per half
  localparam int unsigned RTT_ENTRIES = 16;
  localparam int unsigned RTT_ID_W = $clog2(RTT_ENTRIES);

  typedef logic [RTT_ID_W-1:0] rtt_id_t;

  // Debug address of one unit: slot, row pair and plane
  localparam int unsigned UNIT_DBG_ADDR_W = 14;

  typedef enum logic [1:0] {
    SLOT_INVALID = 2'd0,
    SLOT_PENDING = 2'd1,
    SLOT_VALID   = 2'd2,
    SLOT_ERROR   = 2'd3
  } slot_state_e;

  // Set of a tile within its half, from the column bits above the half bit
  // and the row. The row is mixed in so that a column of tiles, as left by
  // the clamp at the source edge, spreads over the sets.
  function automatic set_t tile_set(set_t column, set_t row);
    return column + row;
  endfunction

  function automatic set_t set_column(set_t set, set_t row);
    return set - row;
  endfunction

  // Raster position of a touch, output line above quad column
  localparam int unsigned STAMP_W = OUT_Y_W + OUT_QX_W;

  typedef logic [STAMP_W-1:0] stamp_t;

  // Directory entry of one way, as read out for a set

  typedef struct packed {
    slot_state_e state;
    tag_t        tag;
    ticket_t     ticket;
    seq_t        pin;
    stamp_t      stamp;
    logic        pin_valid;
    logic        held;
    logic        pref;
    logic        pf_fill;
  } dir_slot_t;

  // ==========================================================================
  // Store geometry
  // ==========================================================================
  localparam int unsigned ROW_PAIRS = TILE_DIM / 2;
  localparam int unsigned PAIR_TEXELS = 2 * TILE_DIM;
  localparam int unsigned BANK_W = PAIR_TEXELS * CH_W;
  localparam int unsigned RP_W = $clog2(ROW_PAIRS);
  localparam int unsigned WIN_COLS = 8;
  localparam int unsigned WIN_ROWS = 4;
  localparam int unsigned PHASE_W = $clog2(TILE_DIM);
  localparam int unsigned WIN_COL_W = $clog2(WIN_COLS);
  localparam int unsigned WIN_ROW_W = $clog2(WIN_ROWS);

  typedef logic [BANK_W-1:0] bank_word_t;
  typedef logic signed [TEXEL_W-1:0] texel_idx_t;
  typedef logic signed [TEXEL_W-PHASE_W-1:0] tile_idx_t;

  // ==========================================================================
  // Quad record
  // ==========================================================================
  // Tiles of a window are indexed [row][col], row 0 the upper tile row and
  // col 0 the left tile column. The left column lies in half col_parity.
  typedef struct packed {
    logic [PHASE_W-1:0]    col_phase;
    logic                  col_parity;
    logic [PHASE_W-1:0]    row_phase;
    logic [1:0][1:0]       need;
    half_addr_t [1:0][1:0] addr;
  } win_t;

  // Taps of one pixel in one channel, positions relative to the window.
  // outside is indexed {row_step, col_step} of the texel.
  typedef struct packed {
    logic [WIN_COL_W-1:0] col;
    logic                 col_step;
    logic [WIN_ROW_W-1:0] row;
    logic                 row_step;
    logic [SUBPIX_W-1:0]  fx;
    logic [SUBPIX_W-1:0]  fy;
    logic [3:0]           outside;
  } tap_t;

  typedef struct packed {
    logic [FRAME_NUM_W-1:0]          frame;
    logic [OUT_Y_W-1:0]              line;
    logic [OUT_QX_W-1:0]             qx;
    logic                            sof;
    logic                            eol;
    logic [QUAD_PIX-1:0]             oor;
    logic [QUAD_PIX-1:0]             mask;
    logic                            last;
    logic                            wait_ticket;
    ticket_t                         ticket;
    win_t [NUM_CH-1:0]               win;
    tap_t [QUAD_PIX-1:0][NUM_CH-1:0] tap;
  } quad_rec_t;

  localparam int unsigned QUAD_REC_W = $bits(quad_rec_t);

  // ==========================================================================
  // Lookup pass
  // ==========================================================================
  // A pass is one record's worth of a quad. Its tile requests are grouped
  // per directory half as [channel][tile row], the column being the one of
  // the window that lies in that half.
  typedef struct packed {
    logic                need;
    logic [TILE_X_W-1:0] tx;
    logic [TILE_Y_W-1:0] ty;
  } tile_req_t;

  typedef tile_req_t [CACHE_HALVES-1:0][NUM_CH-1:0][1:0] pass_reqs_t;

  typedef struct packed {
    seq_t       seq;
    pass_reqs_t reqs;
    quad_rec_t  rec;
  } pass_t;

  // ==========================================================================
  // Tickets
  // ==========================================================================
  // Tickets from the completed count up to the next ticket are in flight,
  // and any other ticket has completed. After a wrap an old ticket can fall
  // inside the window again. Its record then waits for the newer fill,
  // which delays it but keeps its data correct.
  function automatic logic ticket_in_flight(ticket_t t, ticket_t completed, ticket_t issued);
    ticket_t age;
    ticket_t window;
    age    = t - completed;
    window = issued - completed;
    return age < window;
  endfunction

endpackage
