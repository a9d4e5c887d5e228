// ============================================================================
// pa_pkg.sv : shared widths, fields and records
// ============================================================================

// Some constants (BORDER_CLAMP, CH_B, DEBUG_IDS, MAX_TILE_BEATS, TILE_PIX)
// are read only by testbenches, checkers and formal harnesses.
// verilator lint_off UNUSEDPARAM
package pa_pkg;

  // ==========================================================================
  // Bus widths
  // ==========================================================================
  localparam int unsigned APB_ADDR_W = 16;
  localparam int unsigned APB_DATA_W = 32;

  localparam int unsigned AXI_ADDR_W = 40;
  localparam int unsigned AXI_DATA_W = 256;
  localparam int unsigned AXI_ID_W   = 6;
  localparam int unsigned AXI_LEN_W  = 8;
  localparam int unsigned AXI_BEAT_BYTES = AXI_DATA_W / 8;

  localparam logic [2:0] AXI_SIZE_32B  = 3'b101;
  localparam logic [1:0] AXI_BURST_INC = 2'b01;
  localparam logic [3:0] AXI_CACHE_RD  = 4'b0011;
  localparam logic [2:0] AXI_PROT_RD   = 3'b000;

  typedef enum logic [1:0] {
    AXI_OKAY   = 2'b00,
    AXI_EXOKAY = 2'b01,
    AXI_SLVERR = 2'b10,
    AXI_DECERR = 2'b11
  } axi_resp_e;

  // ==========================================================================
  // AXI ID pools and read clients
  // ==========================================================================
  localparam int unsigned RD_TAG_W = AXI_ID_W;

  localparam int unsigned TILE_ID_BASE  = 0;
`ifdef PA_REDUCED
  localparam int unsigned TILE_IDS      = 32;
`else
  localparam int unsigned TILE_IDS      = 48;
`endif
  localparam int unsigned HDR_ID_BASE   = 48;
  localparam int unsigned HDR_IDS       = 8;
  localparam int unsigned MESH_ID_BASE  = 56;
  localparam int unsigned MESH_IDS      = 2;
  // One ID per layer, with several reads in flight on it in order
  localparam int unsigned LAYER_ID_BASE = 58;
  localparam int unsigned LAYER_IDS     = 3;
  localparam int unsigned DEBUG_ID_BASE = 63;
  localparam int unsigned DEBUG_IDS     = 1;

  localparam int unsigned NUM_CLIENTS = 5;

  typedef enum logic [2:0] {
    CLIENT_MESH  = 3'd0,
    CLIENT_HDR   = 3'd1,
    CLIENT_TILE  = 3'd2,
    CLIENT_LAYER = 3'd3,
    CLIENT_DEBUG = 3'd4
  } rd_client_e;

  localparam int unsigned MAX_TILE_BEATS  = 8;
  localparam int unsigned MAX_ROW_BEATS   = 16;
  localparam int unsigned AXI_4KB_SHIFT   = 12;

  // ==========================================================================
  // Pixels and quads
  // ==========================================================================
  localparam int unsigned NUM_EYES  = 2;
  localparam int unsigned NUM_CH    = 3;
  localparam int unsigned CH_W      = 10;
  localparam int unsigned PIX_W     = NUM_CH * CH_W;
  localparam int unsigned QUAD_PIX  = 4;
  localparam int unsigned QUAD_W    = QUAD_PIX * PIX_W;
  localparam int unsigned FRAC_OUT_W = 4;
  localparam int unsigned SCH_W     = CH_W + FRAC_OUT_W;
  localparam int unsigned FRAME_NUM_W = 2;

  localparam int unsigned CH_R = 0;
  localparam int unsigned CH_G = 1;
  localparam int unsigned CH_B = 2;

  typedef logic [CH_W-1:0] ch_t;
  typedef logic [SCH_W-1:0] sch_t;

  // RGB 10:10:10, R in the low bits
  typedef struct packed {
    ch_t b;
    ch_t g;
    ch_t r;
  } rgb_t;

  // ==========================================================================
  // Output raster and display timing
  // ==========================================================================
  localparam int unsigned OUT_X_W  = 12;
  localparam int unsigned OUT_QX_W = 10;
  localparam int unsigned OUT_Y_W  = 12;
  localparam int unsigned HTOT_W   = 12;
  localparam int unsigned VTOT_W   = 12;
  localparam int unsigned LEAD_W   = 13;
  localparam int unsigned SLICE_LINES = 32;
  localparam int unsigned SLICE_W  = 8;

  // Largest DISP_HACT the line buffers hold, and the probe index of a line
`ifdef PA_REDUCED
  localparam int unsigned LINE_QUADS_MAX = 128;
`else
  localparam int unsigned LINE_QUADS_MAX = 1024;
`endif
  localparam int unsigned PROBE_W        = $clog2(LINE_QUADS_MAX / 2);

  typedef struct packed {
    logic [OUT_QX_W-1:0] hact;
    logic [HTOT_W-1:0]   htot;
    logic [OUT_Y_W-1:0]  vact;
    logic [VTOT_W-1:0]   vtot;
    logic [LEAD_W-1:0]   latch_lead;
  } disp_cfg_t;

  // ==========================================================================
  // Eye buffer tiles
  // ==========================================================================
  localparam int unsigned TILE_DIM         = 8;
  localparam int unsigned TILE_PIX         = TILE_DIM * TILE_DIM;
  localparam int unsigned TILE_BYTES       = 256;
  localparam int unsigned SECTOR_BYTES     = 32;
  localparam int unsigned SECTORS_PER_TILE = TILE_BYTES / SECTOR_BYTES;
  localparam int unsigned HDR_BLOCK_COLS   = 8;
  localparam int unsigned HDR_BLOCK_ROWS   = 4;
  localparam int unsigned SRC_DIM_W        = 13;
  localparam int unsigned TILE_X_W         = 9;
  localparam int unsigned TILE_Y_W         = 9;
  localparam int unsigned TEXEL_W          = 14;
  localparam int unsigned BPR_FIELD_BITS   = 48;
  localparam int unsigned BPR_WIDTH_MAX    = 10;

  typedef enum logic [1:0] {
    MODE_CONST = 2'd0,
    MODE_BPR   = 2'd1,
    MODE_RAW   = 2'd2,
    MODE_RSVD  = 2'd3
  } tile_mode_e;

  typedef struct packed {
    tile_mode_e mode;
    logic [2:0] reserved;
    logic [2:0] sectors_m1;
  } tile_hdr_t;

  // Decoded tile as written to the store: plane, row, column
  typedef logic [NUM_CH-1:0][TILE_DIM-1:0][TILE_DIM-1:0][CH_W-1:0] tile_data_t;

  // ==========================================================================
  // Coordinates
  // ==========================================================================
  localparam int unsigned COEF_W      = 32;
  localparam int unsigned POSE_TAG_W  = 16;
  localparam int unsigned NUM_COEF    = 9;
  localparam int unsigned SUBPIX_W    = 6;
  localparam int unsigned COORD_W     = 20;
  localparam int signed   COORD_MIN   = -65536;
  localparam int signed   COORD_LIMIT = 262144;
  localparam int unsigned W_MIN_LOG2  = 28;

  // Perspective divide: W, the numerators N X and N Y, the quotient
  // floor(2^22 N X / W) and its quotient by N
  localparam int unsigned DEN_W       = 49;
  localparam int unsigned DIV_DEN_W   = DEN_W - 1;
  localparam int unsigned NUM_W       = 57;
  localparam int unsigned DIV_QUOT_W  = 32;
  localparam int unsigned HOM_Q_W     = 29;
  localparam int unsigned RECIP_W     = 24;
  localparam int unsigned RECIP_EXP_W = $clog2(DIV_DEN_W);

  typedef logic signed [COEF_W-1:0] coef_t;

  // Homography rows (a b c / d e f / g h i), formats in the specification
  typedef struct packed {
    coef_t a;
    coef_t b;
    coef_t c;
    coef_t d;
    coef_t e;
    coef_t f;
    coef_t g;
    coef_t h;
    coef_t i;
  } homography_t;

  typedef struct packed {
    homography_t            hom;
    logic [POSE_TAG_W-1:0]  tag;
  } pose_t;

  typedef struct packed {
    logic signed [COORD_W-1:0] v;
    logic signed [COORD_W-1:0] u;
  } coord_t;

  // ==========================================================================
  // Lens mesh
  // ==========================================================================
  localparam int unsigned MESH_CELLS     = 64;
  localparam int unsigned MESH_VERTS     = MESH_CELLS + 1;
  localparam int unsigned MESH_OFS_W     = 16;
  localparam int unsigned MESH_VERT_W    = NUM_CH * 2 * MESH_OFS_W;
  localparam int unsigned MESH_ROW_BYTES = MESH_VERTS * MESH_VERT_W / 8;
  localparam int unsigned CELL_W         = 7;
  localparam int unsigned MESH_IDX_W     = 7;

  // Cell area N and the walk records, each quotient and remainder by N. N is
  // at most 63 x 63, so a remainder fits 12 bits.
  localparam int unsigned AREA_W         = 13;
  localparam int unsigned AREA_REM_W     = 12;
  localparam int unsigned MESH_AXES      = 2 * NUM_CH;
  localparam int unsigned MESH_Q_W       = 20;
  localparam int unsigned MESH_REC_Q_W   = 18;
  localparam int unsigned MESH_REC_W     = MESH_REC_Q_W + AREA_REM_W;

  // One vertex: (dx, dy) per channel in 1/64 pixel
  typedef struct packed {
    logic signed [MESH_OFS_W-1:0] b_dy;
    logic signed [MESH_OFS_W-1:0] b_dx;
    logic signed [MESH_OFS_W-1:0] g_dy;
    logic signed [MESH_OFS_W-1:0] g_dx;
    logic signed [MESH_OFS_W-1:0] r_dy;
    logic signed [MESH_OFS_W-1:0] r_dx;
  } mesh_vert_t;

  // ==========================================================================
  // Tile cache
  // ==========================================================================
  // Formal harnesses shrink the cache through PA_CACHE_SLOTS, which takes
  // precedence over the reduced build.
`ifdef PA_CACHE_SLOTS
  localparam int unsigned CACHE_SLOTS    = `PA_CACHE_SLOTS;
`elsif PA_REDUCED
  localparam int unsigned CACHE_SLOTS    = 128;
`else
  localparam int unsigned CACHE_SLOTS    = 1024;
`endif
  localparam int unsigned CACHE_HALVES   = 2;
  localparam int unsigned CACHE_WAYS     = 8;
  localparam int unsigned HALF_SLOTS     = CACHE_SLOTS / CACHE_HALVES;
  localparam int unsigned CACHE_SETS     = HALF_SLOTS / CACHE_WAYS;
  localparam int unsigned SLOT_W         = $clog2(CACHE_SLOTS);
  localparam int unsigned TICKET_W       = 16;
  localparam int unsigned QUAD_SEQ_W     = 22;
  localparam int unsigned SAMPLE_QUEUE_DEPTH = 512;
  localparam int unsigned FILL_RING_ENTRIES  = TILE_IDS;
`ifdef PA_REDUCED
  localparam int unsigned HDR_CACHE_SECTORS  = 32;
`else
  localparam int unsigned HDR_CACHE_SECTORS  = 128;
`endif

  // Slot and header-line fields of a debug address, as in the register map
  localparam int unsigned DBG_SLOT_FIELD_W   = 10;
  localparam int unsigned DBG_HDR_LINE_W     = 7;

  // ==========================================================================
  // Scan-ahead prefetch
  // ==========================================================================
  // Lead in output lines (PREFETCH register), and the cap on slots that
  // were filled by prefetch and not yet referenced by demand. The cap is
  // larger until the frame's first demand lookup, because nothing is live
  // then and the first lines need more than one tile row.
  localparam int unsigned PF_LEAD_W       = 4;
  localparam int unsigned PF_LEAD_DEFAULT = 4;
`ifdef PA_REDUCED
  localparam int unsigned PF_CAP          = 48;
  localparam int unsigned PF_CAP_START    = 96;
`else
  localparam int unsigned PF_CAP          = 384;
  localparam int unsigned PF_CAP_START    = 768;
`endif

  // ==========================================================================
  // Dither and layers
  // ==========================================================================
  typedef enum logic [1:0] {
    DITHER_10 = 2'd0,
    DITHER_8  = 2'd1,
    DITHER_6  = 2'd2,
    DITHER_RSVD = 2'd3
  } dither_e;

  localparam int unsigned NUM_LAYERS     = 3;
  localparam int unsigned LAYER_PIX_BITS = 64;
  localparam int unsigned LAYER_STRIDE_W = 16;

  // Layer FIFO: one whole row piece and half of the next. Reduced rows are
  // at most 128 quads, so a piece is never longer.
`ifdef PA_REDUCED
  localparam int unsigned LAYER_FIFO_QUADS = 192;
`else
  localparam int unsigned LAYER_FIFO_QUADS = 384;
`endif

  typedef struct packed {
    logic                      en;
    logic [AXI_ADDR_W-1:0]     base;
    logic [LAYER_STRIDE_W-1:0] stride;
    logic [OUT_QX_W-1:0]       qx0;
    logic [OUT_QX_W-1:0]       qw;
    logic [OUT_Y_W-1:0]        y0;
    logic [OUT_Y_W-1:0]        h;
  } layer_cfg_t;

  // Premultiplied layer pixel, 10 bits a channel
  typedef struct packed {
    ch_t a;
    ch_t b;
    ch_t g;
    ch_t r;
  } rgba_t;

  // ==========================================================================
  // Active configuration of one eye
  // ==========================================================================
  typedef struct packed {
    logic [AXI_ADDR_W-1:0]          eb_base;
    logic [AXI_ADDR_W-1:0]          hdr_base;
    logic [SRC_DIM_W-1:0]           src_w;
    logic [SRC_DIM_W-1:0]           src_h;
    logic                           border_mode;
    rgb_t                           border_color;
    rgb_t                           fallback_color;
    logic                           mesh_en;
    logic [AXI_ADDR_W-1:0]          mesh_base;
    logic [CELL_W-1:0]              cell_w;
    logic [CELL_W-1:0]              cell_h;
    dither_e                        dither;
    layer_cfg_t [NUM_LAYERS-1:0]    layer;
    logic [PF_LEAD_W-1:0]           pf_lead;
  } eye_cfg_t;

  localparam logic BORDER_CLAMP = 1'b0;
  localparam logic BORDER_COLOR = 1'b1;

  // ==========================================================================
  // Records between units
  // ==========================================================================

  // Coordinate generator to lookup, one quad
  typedef struct packed {
    logic [FRAME_NUM_W-1:0]                   frame;
    logic [OUT_Y_W-1:0]                       line;
    logic [OUT_QX_W-1:0]                      qx;
    logic                                     sof;
    logic                                     eol;
    logic [QUAD_PIX-1:0]                      oor;
    coord_t [QUAD_PIX-1:0][NUM_CH-1:0]        coord;
  } quad_coord_t;

  // Sampler to compositor, 10.4 channels
  typedef struct packed {
    logic [FRAME_NUM_W-1:0]                   frame;
    logic [OUT_Y_W-1:0]                       line;
    logic [OUT_QX_W-1:0]                      qx;
    logic                                     sof;
    logic                                     eol;
    logic [QUAD_PIX-1:0]                      err;
    sch_t [QUAD_PIX-1:0][NUM_CH-1:0]          pix;
  } samp_quad_t;

  // Compositor to output FIFO
  typedef struct packed {
    logic [FRAME_NUM_W-1:0]                   frame;
    logic                                     sof;
    logic                                     eol;
    rgb_t [QUAD_PIX-1:0]                      pix;
  } out_quad_t;

  // Directory to fill path
  typedef struct packed {
    logic [TILE_X_W-1:0]  tx;
    logic [TILE_Y_W-1:0]  ty;
    logic [SLOT_W-1:0]    slot;
    logic [TICKET_W-1:0]  ticket;
  } fill_req_t;

  // ==========================================================================
  // Events and counters
  // ==========================================================================
  localparam int unsigned IRQ_W = 8;

  localparam int unsigned IRQ_UNDERFLOW    = 0;
  localparam int unsigned IRQ_TILE_ERR     = 1;
  localparam int unsigned IRQ_HDR_ERR      = 2;
  localparam int unsigned IRQ_MESH_ERR     = 3;
  localparam int unsigned IRQ_LAYER_ERR    = 4;
  localparam int unsigned IRQ_POSE_OVERRUN = 5;
  localparam int unsigned IRQ_FRAME_START  = 6;
  localparam int unsigned IRQ_SLICE_LATCH  = 7;

  localparam int unsigned NUM_COUNTERS = 32;

  // Counter indices, as in the register map
  localparam int unsigned CNT_FRAMES           = 0;
  localparam int unsigned CNT_ABORTS           = 1;
  localparam int unsigned CNT_UNDERFLOWS       = 2;
  localparam int unsigned CNT_UNDERFLOW_PIXELS = 3;
  localparam int unsigned CNT_TILE_ERRORS      = 4;
  localparam int unsigned CNT_HDR_ERRORS       = 5;
  localparam int unsigned CNT_MESH_ERRORS      = 6;
  localparam int unsigned CNT_LAYER_ERRORS     = 7;
  localparam int unsigned CNT_POSE_OVERRUNS    = 8;
  localparam int unsigned CNT_TILE_READS       = 9;
  localparam int unsigned CNT_TILE_BEATS       = 10;
  localparam int unsigned CNT_HDR_READS        = 11;
  localparam int unsigned CNT_MESH_BEATS       = 12;
  localparam int unsigned CNT_LAYER_BEATS      = 13;
  localparam int unsigned CNT_LOOKUPS          = 14;
  localparam int unsigned CNT_MISSES           = 15;
  localparam int unsigned CNT_PREFETCH_FILLS   = 16;
  localparam int unsigned CNT_LOOKUP_STALLS    = 17;
  localparam int unsigned CNT_TICKET_WAITS     = 18;
  localparam int unsigned CNT_QUADS_OUT        = 19;
  localparam int unsigned CNT_PF_LOOKUPS       = 20;
  localparam int unsigned CNT_PF_DUPLICATES    = 21;
  localparam int unsigned CNT_PF_LATE          = 22;
  localparam int unsigned CNT_PF_RETRIES       = 23;
  localparam int unsigned CNT_PF_RETRY_LOST    = 24;
  localparam int unsigned CNT_LISTED           = 25;

  // Largest number of events of one counter in one clock
  localparam int unsigned CNT_INC_W = 4;
  localparam int unsigned CNT_W        = 32;
  localparam int unsigned CNT_IDX_W    = $clog2(NUM_COUNTERS);

  // ==========================================================================
  // Debug readback
  // ==========================================================================
  localparam int unsigned DBG_ADDR_W = AXI_ADDR_W;

  typedef enum logic [1:0] {
    DBG_MEMORY     = 2'd0,
    DBG_TILE_STORE = 2'd1,
    DBG_DIRECTORY  = 2'd2,
    DBG_HDR_CACHE  = 2'd3
  } dbg_target_e;

endpackage
// verilator lint_on UNUSEDPARAM
