// ============================================================================
// pa_ram_dc.sv : dual-clock 1R1W RAM wrapper
// ============================================================================

module pa_ram_dc
  import pa_ram_pkg::*;
#(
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

  localparam bit UseMacro = macro_needed(DEPTH, WIDTH);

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
    localparam macro_tiling_t Tiling = macro_tiling(DEPTH, WIDTH, MACRO_RF);
    localparam int unsigned WideAddrWidth = Tiling.row_width + Tiling.tile_addr_width;

    logic [         WideAddrWidth-1:0] waddr_wide;
    logic [         WideAddrWidth-1:0] raddr_wide;
    logic [Tiling.tile_addr_width-1:0] tile_waddr;
    logic [Tiling.tile_addr_width-1:0] tile_raddr;
    logic [      Tiling.row_width-1:0] write_row;
    logic [      Tiling.row_width-1:0] read_row;
    logic [     Tiling.tile_width-1:0] tile_wdata [Tiling.cols];
    logic [     Tiling.tile_width-1:0] tile_rdata [Tiling.rows] [Tiling.cols];

    assign waddr_wide = WideAddrWidth'(waddr);
    assign raddr_wide = WideAddrWidth'(raddr);
    assign tile_waddr = waddr_wide[Tiling.tile_addr_width-1:0];
    assign tile_raddr = raddr_wide[Tiling.tile_addr_width-1:0];
    assign write_row  = waddr_wide[WideAddrWidth-1-:Tiling.row_width];
    assign read_row   = raddr_wide[WideAddrWidth-1-:Tiling.row_width];

    for (genvar r = 0; r < Tiling.rows; r++) begin : g_row
      logic row_we;
      logic row_re;

      assign row_we = we && (write_row == Tiling.row_width'(r));
      assign row_re = re && (read_row == Tiling.row_width'(r));

      for (genvar c = 0; c < Tiling.cols; c++) begin : g_col
        case (Tiling.macro)
          FAKEREGFILE_128X64: begin : g_128x64
            fakeregfile_128x64 u_macro (
                .rdata_out(tile_rdata[r][c]),
                .raddr_in (tile_raddr),
                .ren_in   (row_re),
                .wdata_in (tile_wdata[c]),
                .waddr_in (tile_waddr),
                .wen_in   (row_we),
                .wmask_in ({Tiling.tile_width{1'b1}}),
                .rclk     (rclk),
                .wclk     (wclk)
            );
          end
          FAKEREGFILE_64X64: begin : g_64x64
            fakeregfile_64x64 u_macro (
                .rdata_out(tile_rdata[r][c]),
                .raddr_in (tile_raddr),
                .ren_in   (row_re),
                .wdata_in (tile_wdata[c]),
                .waddr_in (tile_waddr),
                .wen_in   (row_we),
                .wmask_in ({Tiling.tile_width{1'b1}}),
                .rclk     (rclk),
                .wclk     (wclk)
            );
          end
          default:
          begin : g_32x46
            fakeregfile_32x46 u_macro (
                .rdata_out(tile_rdata[r][c]),
                .raddr_in (tile_raddr),
                .ren_in   (row_re),
                .wdata_in (tile_wdata[c]),
                .waddr_in (tile_waddr),
                .wen_in   (row_we),
                .wmask_in ({Tiling.tile_width{1'b1}}),
                .rclk     (rclk),
                .wclk     (wclk)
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
        .clk       (rclk),
        .read      (re),
        .row       (read_row),
        .wdata     (wdata),
        .tile_wdata(tile_wdata),
        .tile_rdata(tile_rdata),
        .rdata     (rdata)
    );
  end

endmodule
