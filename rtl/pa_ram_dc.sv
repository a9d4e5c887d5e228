// ============================================================================
// pa_ram_dc.sv : dual-clock 1R1W RAM wrapper
// ============================================================================

module pa_ram_dc #(
    parameter int unsigned DEPTH = 512,
    parameter int unsigned WIDTH = 122
) (
    input  logic                     wclk,
    input  logic                     we,
    input  logic [$clog2(DEPTH)-1:0] waddr,
    input  logic [        WIDTH-1:0] wdata,
    input  logic                     rclk,
    input  logic                     re,
    input  logic [$clog2(DEPTH)-1:0] raddr,
    output logic [        WIDTH-1:0] rdata
);

`ifdef SYNTHESIS
  localparam int unsigned FlopLimit = 4096;
  localparam bit UseMacro = DEPTH * WIDTH > FlopLimit;
`else
  localparam bit UseMacro = 1'b0;
`endif

  // ==========================================================================
  // Macro table
  // ==========================================================================
  // Footprints are in units of 10 nm. Every instance is charged a 2 um halo
  // on each side plus a fixed 400 um2, so that a wide array is not split
  // into dozens of small macros to save a few bits.
  typedef struct packed {
    int unsigned depth;
    int unsigned width;
    int unsigned size_x;
    int unsigned size_y;
  } shape_t;

  localparam int unsigned MacroCount = 3;
  localparam longint unsigned Halo = 400;
  localparam longint unsigned Overhead = 4_000_000;

  function automatic shape_t macro_shape(int unsigned index);
    case (index)
      0: return '{128, 64, 836, 3360};  // fakeregfile_128x64
      1: return '{64, 64, 836, 2800};  // fakeregfile_64x64
      default: return '{32, 46, 608, 1680};  // fakeregfile_32x46
    endcase
  endfunction

  function automatic int unsigned pick_macro();
    longint unsigned best_cost = 0;
    int unsigned     best = 0;
    for (int unsigned m = 0; m < MacroCount; m++) begin
      shape_t          shape = macro_shape(m);
      int unsigned     rows = (DEPTH + shape.depth - 1) / shape.depth;
      int unsigned     cols = (WIDTH + shape.width - 1) / shape.width;
      longint unsigned area = (64'(shape.size_x) + Halo) * (64'(shape.size_y) + Halo);
      longint unsigned cost = 64'(rows) * 64'(cols) * (area + Overhead);
      if (m == 0 || cost < best_cost) begin
        best_cost = cost;
        best      = m;
      end
    end
    return best;
  endfunction

  // ==========================================================================
  // Flop array
  // ==========================================================================
  if (!UseMacro) begin : g_flops
    logic [WIDTH-1:0] mem[DEPTH];

    always_ff @(posedge wclk) begin
      if (we) begin
        mem[waddr] <= wdata;
      end
    end

    always_ff @(posedge rclk) begin
      if (re) begin
        rdata <= mem[raddr];
      end
    end

    // ========================================================================
    // Macro tiling
    // ========================================================================
  end else begin : g_macro
    localparam int unsigned Macro = pick_macro();
    localparam shape_t Shape = macro_shape(Macro);
    localparam int unsigned TileDepth = Shape.depth;
    localparam int unsigned TileWidth = Shape.width;
    localparam int unsigned TileAddrWidth = $clog2(TileDepth);
    localparam int unsigned Rows = (DEPTH + TileDepth - 1) / TileDepth;
    localparam int unsigned Cols = (WIDTH + TileWidth - 1) / TileWidth;
    localparam int unsigned RowWidth = (Rows > 1) ? $clog2(Rows) : 1;
    localparam int unsigned WideAddrWidth = RowWidth + TileAddrWidth;

    logic [ WideAddrWidth-1:0] waddr_wide;
    logic [ WideAddrWidth-1:0] raddr_wide;
    logic [Cols*TileWidth-1:0] wdata_wide;
    logic [Cols*TileWidth-1:0] row_rdata    [Rows];
    logic [      RowWidth-1:0] read_row;
    logic                      read_pending;
    logic [         WIDTH-1:0] rdata_hold;

    assign waddr_wide = WideAddrWidth'(waddr);
    assign raddr_wide = WideAddrWidth'(raddr);
    assign wdata_wide = (Cols * TileWidth)'(wdata);

    for (genvar r = 0; r < Rows; r++) begin : g_row
      logic row_we;
      logic row_re;

      assign row_we = we && (waddr_wide[WideAddrWidth-1-:RowWidth] == RowWidth'(r));
      assign row_re = re && (raddr_wide[WideAddrWidth-1-:RowWidth] == RowWidth'(r));

      for (genvar c = 0; c < Cols; c++) begin : g_col
        logic [TileWidth-1:0] tile_rdata;

        assign row_rdata[r][c*TileWidth+:TileWidth] = tile_rdata;

        case (Macro)
          0: begin : g_128x64
            fakeregfile_128x64 u_macro (
                .rdata_out(tile_rdata),
                .raddr_in (raddr_wide[TileAddrWidth-1:0]),
                .ren_in   (row_re),
                .wdata_in (wdata_wide[c*TileWidth+:TileWidth]),
                .waddr_in (waddr_wide[TileAddrWidth-1:0]),
                .wen_in   (row_we),
                .wmask_in ({TileWidth{1'b1}}),
                .rclk     (rclk),
                .wclk     (wclk)
            );
          end
          1: begin : g_64x64
            fakeregfile_64x64 u_macro (
                .rdata_out(tile_rdata),
                .raddr_in (raddr_wide[TileAddrWidth-1:0]),
                .ren_in   (row_re),
                .wdata_in (wdata_wide[c*TileWidth+:TileWidth]),
                .waddr_in (waddr_wide[TileAddrWidth-1:0]),
                .wen_in   (row_we),
                .wmask_in ({TileWidth{1'b1}}),
                .rclk     (rclk),
                .wclk     (wclk)
            );
          end
          default:
          begin : g_32x46
            fakeregfile_32x46 u_macro (
                .rdata_out(tile_rdata),
                .raddr_in (raddr_wide[TileAddrWidth-1:0]),
                .ren_in   (row_re),
                .wdata_in (wdata_wide[c*TileWidth+:TileWidth]),
                .waddr_in (waddr_wide[TileAddrWidth-1:0]),
                .wen_in   (row_we),
                .wmask_in ({TileWidth{1'b1}}),
                .rclk     (rclk),
                .wclk     (wclk)
            );
          end
        endcase
      end
    end

    // The macro output is only valid after a read, so it is captured in a
    // hold register to keep rdata stable between reads.
    always_ff @(posedge rclk) begin
      read_pending <= re;
      if (re) begin
        read_row <= raddr_wide[WideAddrWidth-1-:RowWidth];
      end
      rdata_hold <= rdata;
    end

    assign rdata = read_pending ? row_rdata[read_row][WIDTH-1:0] : rdata_hold;
  end

endmodule
