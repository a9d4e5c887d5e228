// ============================================================================
// pa_ram_sp.sv : single-port RAM wrapper
// ============================================================================

module pa_ram_sp
  import pa_ram_pkg::*;
#(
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

  localparam bit UseMacro = macro_needed(DEPTH, WIDTH);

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
    localparam macro_tiling_t Tiling = macro_tiling(DEPTH, WIDTH, MACRO_SP);
    localparam int unsigned WideAddrWidth = Tiling.row_width + Tiling.tile_addr_width;

    logic [         WideAddrWidth-1:0] addr_wide;
    logic [Tiling.tile_addr_width-1:0] tile_addr;
    logic [      Tiling.row_width-1:0] row;
    logic [     Tiling.tile_width-1:0] tile_wdata[Tiling.cols];
    logic [     Tiling.tile_width-1:0] tile_rdata[Tiling.rows] [Tiling.cols];

    assign addr_wide = WideAddrWidth'(addr);
    assign tile_addr = addr_wide[Tiling.tile_addr_width-1:0];
    assign row       = addr_wide[WideAddrWidth-1-:Tiling.row_width];

    for (genvar r = 0; r < Tiling.rows; r++) begin : g_row
      logic row_en;

      assign row_en = en && (row == Tiling.row_width'(r));

      for (genvar c = 0; c < Tiling.cols; c++) begin : g_col
        case (Tiling.macro)
          FAKERAM7_2048X39: begin : g_2048x39
            fakeram7_2048x39 u_macro (
                .rd_out (tile_rdata[r][c]),
                .addr_in(tile_addr),
                .we_in  (we),
                .wd_in  (tile_wdata[c]),
                .clk    (clk),
                .ce_in  (row_en)
            );
          end
          FAKERAM7_256X256: begin : g_256x256
            fakeram7_256x256 u_macro (
                .rd_out (tile_rdata[r][c]),
                .addr_in(tile_addr),
                .we_in  (we),
                .wd_in  (tile_wdata[c]),
                .clk    (clk),
                .ce_in  (row_en)
            );
          end
          FAKERAM7_64X256: begin : g_64x256
            fakeram7_64x256 u_macro (
                .rd_out (tile_rdata[r][c]),
                .addr_in(tile_addr),
                .we_in  (we),
                .wd_in  (tile_wdata[c]),
                .clk    (clk),
                .ce_in  (row_en)
            );
          end
          FAKERAM_256X128: begin : g_256x128
            fakeram_256x128 u_macro (
                .rd_out (tile_rdata[r][c]),
                .addr_in(tile_addr),
                .we_in  (we),
                .wd_in  (tile_wdata[c]),
                .clk    (clk),
                .ce_in  (row_en)
            );
          end
          FAKERAM_256X64: begin : g_256x64
            fakeram_256x64 u_macro (
                .rd_out (tile_rdata[r][c]),
                .addr_in(tile_addr),
                .we_in  (we),
                .wd_in  (tile_wdata[c]),
                .clk    (clk),
                .ce_in  (row_en)
            );
          end
          FAKERAM7_128X64: begin : g_128x64
            fakeram7_128x64 u_macro (
                .rd_out (tile_rdata[r][c]),
                .addr_in(tile_addr),
                .we_in  (we),
                .wd_in  (tile_wdata[c]),
                .clk    (clk),
                .ce_in  (row_en)
            );
          end
          FAKERAM7_256X34: begin : g_256x34
            fakeram7_256x34 u_macro (
                .rd_out (tile_rdata[r][c]),
                .addr_in(tile_addr),
                .we_in  (we),
                .wd_in  (tile_wdata[c]),
                .clk    (clk),
                .ce_in  (row_en)
            );
          end
          FAKERAM7_256X32: begin : g_256x32
            fakeram7_256x32 u_macro (
                .rd_out (tile_rdata[r][c]),
                .addr_in(tile_addr),
                .we_in  (we),
                .wd_in  (tile_wdata[c]),
                .clk    (clk),
                .ce_in  (row_en)
            );
          end
          FAKERAM_512X8: begin : g_512x8
            fakeram_512x8 u_macro (
                .rd_out (tile_rdata[r][c]),
                .addr_in(tile_addr),
                .we_in  (we),
                .wd_in  (tile_wdata[c]),
                .clk    (clk),
                .ce_in  (row_en)
            );
          end
          FAKERAM_32X46: begin : g_32x46
            fakeram_32x46 u_macro (
                .rd_out (tile_rdata[r][c]),
                .addr_in(tile_addr),
                .we_in  (we),
                .wd_in  (tile_wdata[c]),
                .clk    (clk),
                .ce_in  (row_en)
            );
          end
          FAKERAM7_64X28: begin : g_64x28
            fakeram7_64x28 u_macro (
                .rd_out (tile_rdata[r][c]),
                .addr_in(tile_addr),
                .we_in  (we),
                .wd_in  (tile_wdata[c]),
                .clk    (clk),
                .ce_in  (row_en)
            );
          end
          FAKERAM7_64X25: begin : g_64x25
            fakeram7_64x25 u_macro (
                .rd_out (tile_rdata[r][c]),
                .addr_in(tile_addr),
                .we_in  (we),
                .wd_in  (tile_wdata[c]),
                .clk    (clk),
                .ce_in  (row_en)
            );
          end
          FAKERAM_64X22: begin : g_64x22
            fakeram_64x22 u_macro (
                .rd_out (tile_rdata[r][c]),
                .addr_in(tile_addr),
                .we_in  (we),
                .wd_in  (tile_wdata[c]),
                .clk    (clk),
                .ce_in  (row_en)
            );
          end
          FAKERAM7_64X21: begin : g_64x21
            fakeram7_64x21 u_macro (
                .rd_out (tile_rdata[r][c]),
                .addr_in(tile_addr),
                .we_in  (we),
                .wd_in  (tile_wdata[c]),
                .clk    (clk),
                .ce_in  (row_en)
            );
          end
          default:
          begin : g_64x20
            fakeram_64x20 u_macro (
                .rd_out (tile_rdata[r][c]),
                .addr_in(tile_addr),
                .we_in  (we),
                .wd_in  (tile_wdata[c]),
                .clk    (clk),
                .ce_in  (row_en)
            );
          end
        endcase
      end
    end

    pa_ram_tiles #(
        .ROWS      (Tiling.rows),
        .COLS      (Tiling.cols),
        .TILE_WIDTH(Tiling.tile_width),
        .WIDTH     (WIDTH)
    ) u_tiles (
        .clk       (clk),
        .read      (en && !we),
        .row       (row),
        .wdata     (wdata),
        .tile_wdata(tile_wdata),
        .tile_rdata(tile_rdata),
        .rdata     (rdata)
    );
  end

endmodule
