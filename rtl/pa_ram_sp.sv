// ============================================================================
// pa_ram_sp.sv : single-port RAM wrapper
// ============================================================================

module pa_ram_sp #(
    parameter int unsigned DEPTH = 512,
    parameter int unsigned WIDTH = 160
) (
    input  logic                     clk,
    input  logic                     en,
    input  logic                     we,
    input  logic [$clog2(DEPTH)-1:0] addr,
    input  logic [        WIDTH-1:0] wdata,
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

  localparam int unsigned MacroCount = 15;
  localparam longint unsigned Halo = 400;
  localparam longint unsigned Overhead = 4_000_000;

  function automatic shape_t macro_shape(int unsigned index);
    case (index)
      0: return '{2048, 39, 2033, 16660};  // fakeram7_2048x39
      1: return '{256, 256, 3325, 8400};  // fakeram7_256x256
      2: return '{64, 256, 3325, 4680};  // fakeram7_64x256
      3: return '{256, 128, 1672, 8400};  // fakeram_256x128
      4: return '{256, 64, 1672, 4200};  // fakeram_256x64
      5: return '{128, 64, 1672, 2160};  // fakeram7_128x64
      6: return '{256, 34, 893, 4200};  // fakeram7_256x34
      7: return '{256, 32, 836, 4200};  // fakeram7_256x32
      8: return '{512, 8, 418, 4200};  // fakeram_512x8
      9: return '{32, 46, 608, 1120};  // fakeram_32x46
      10: return '{64, 28, 1463, 600};  // fakeram7_64x28
      11: return '{64, 25, 1311, 600};  // fakeram7_64x25
      12: return '{64, 22, 589, 1120};  // fakeram_64x22
      13: return '{64, 21, 551, 1120};  // fakeram7_64x21
      default: return '{64, 20, 532, 1120};  // fakeram_64x20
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

    always_ff @(posedge clk) begin
      if (en) begin
        if (we) begin
          mem[addr] <= wdata;
        end else begin
          rdata <= mem[addr];
        end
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

    logic [ WideAddrWidth-1:0] addr_wide;
    logic [ TileAddrWidth-1:0] tile_addr;
    logic [      RowWidth-1:0] row;
    logic [Cols*TileWidth-1:0] wdata_wide;
    logic [Cols*TileWidth-1:0] row_rdata    [Rows];
    logic [      RowWidth-1:0] read_row;
    logic                      read_pending;
    logic [         WIDTH-1:0] rdata_hold;

    assign addr_wide  = WideAddrWidth'(addr);
    assign tile_addr  = addr_wide[TileAddrWidth-1:0];
    assign row        = addr_wide[WideAddrWidth-1-:RowWidth];
    assign wdata_wide = (Cols * TileWidth)'(wdata);

    for (genvar r = 0; r < Rows; r++) begin : g_row
      logic row_en;

      assign row_en = en && (row == RowWidth'(r));

      for (genvar c = 0; c < Cols; c++) begin : g_col
        logic [TileWidth-1:0] tile_wdata;
        logic [TileWidth-1:0] tile_rdata;

        assign tile_wdata                           = wdata_wide[c*TileWidth+:TileWidth];
        assign row_rdata[r][c*TileWidth+:TileWidth] = tile_rdata;

        case (Macro)
          0: begin : g_2048x39
            fakeram7_2048x39 u_macro (
                .rd_out (tile_rdata),
                .addr_in(tile_addr),
                .we_in  (we),
                .wd_in  (tile_wdata),
                .clk    (clk),
                .ce_in  (row_en)
            );
          end
          1: begin : g_256x256
            fakeram7_256x256 u_macro (
                .rd_out (tile_rdata),
                .addr_in(tile_addr),
                .we_in  (we),
                .wd_in  (tile_wdata),
                .clk    (clk),
                .ce_in  (row_en)
            );
          end
          2: begin : g_64x256
            fakeram7_64x256 u_macro (
                .rd_out (tile_rdata),
                .addr_in(tile_addr),
                .we_in  (we),
                .wd_in  (tile_wdata),
                .clk    (clk),
                .ce_in  (row_en)
            );
          end
          3: begin : g_256x128
            fakeram_256x128 u_macro (
                .rd_out (tile_rdata),
                .addr_in(tile_addr),
                .we_in  (we),
                .wd_in  (tile_wdata),
                .clk    (clk),
                .ce_in  (row_en)
            );
          end
          4: begin : g_256x64
            fakeram_256x64 u_macro (
                .rd_out (tile_rdata),
                .addr_in(tile_addr),
                .we_in  (we),
                .wd_in  (tile_wdata),
                .clk    (clk),
                .ce_in  (row_en)
            );
          end
          5: begin : g_128x64
            fakeram7_128x64 u_macro (
                .rd_out (tile_rdata),
                .addr_in(tile_addr),
                .we_in  (we),
                .wd_in  (tile_wdata),
                .clk    (clk),
                .ce_in  (row_en)
            );
          end
          6: begin : g_256x34
            fakeram7_256x34 u_macro (
                .rd_out (tile_rdata),
                .addr_in(tile_addr),
                .we_in  (we),
                .wd_in  (tile_wdata),
                .clk    (clk),
                .ce_in  (row_en)
            );
          end
          7: begin : g_256x32
            fakeram7_256x32 u_macro (
                .rd_out (tile_rdata),
                .addr_in(tile_addr),
                .we_in  (we),
                .wd_in  (tile_wdata),
                .clk    (clk),
                .ce_in  (row_en)
            );
          end
          8: begin : g_512x8
            fakeram_512x8 u_macro (
                .rd_out (tile_rdata),
                .addr_in(tile_addr),
                .we_in  (we),
                .wd_in  (tile_wdata),
                .clk    (clk),
                .ce_in  (row_en)
            );
          end
          9: begin : g_32x46
            fakeram_32x46 u_macro (
                .rd_out (tile_rdata),
                .addr_in(tile_addr),
                .we_in  (we),
                .wd_in  (tile_wdata),
                .clk    (clk),
                .ce_in  (row_en)
            );
          end
          10: begin : g_64x28
            fakeram7_64x28 u_macro (
                .rd_out (tile_rdata),
                .addr_in(tile_addr),
                .we_in  (we),
                .wd_in  (tile_wdata),
                .clk    (clk),
                .ce_in  (row_en)
            );
          end
          11: begin : g_64x25
            fakeram7_64x25 u_macro (
                .rd_out (tile_rdata),
                .addr_in(tile_addr),
                .we_in  (we),
                .wd_in  (tile_wdata),
                .clk    (clk),
                .ce_in  (row_en)
            );
          end
          12: begin : g_64x22
            fakeram_64x22 u_macro (
                .rd_out (tile_rdata),
                .addr_in(tile_addr),
                .we_in  (we),
                .wd_in  (tile_wdata),
                .clk    (clk),
                .ce_in  (row_en)
            );
          end
          13: begin : g_64x21
            fakeram7_64x21 u_macro (
                .rd_out (tile_rdata),
                .addr_in(tile_addr),
                .we_in  (we),
                .wd_in  (tile_wdata),
                .clk    (clk),
                .ce_in  (row_en)
            );
          end
          default:
          begin : g_64x20
            fakeram_64x20 u_macro (
                .rd_out (tile_rdata),
                .addr_in(tile_addr),
                .we_in  (we),
                .wd_in  (tile_wdata),
                .clk    (clk),
                .ce_in  (row_en)
            );
          end
        endcase
      end
    end

    // The macro output is only valid after a read, so it is captured in a
    // hold register to keep rdata stable between reads.
    always_ff @(posedge clk) begin
      read_pending <= en && !we;
      if (en && !we) begin
        read_row <= row;
      end
      rdata_hold <= rdata;
    end

    assign rdata = read_pending ? row_rdata[read_row][WIDTH-1:0] : rdata_hold;
  end

endmodule
