// ============================================================================
// pa_mesh_buf.sv : banked mesh row buffer with two read ports
// ============================================================================

module pa_mesh_buf
  import pa_pkg::*;
#(
    parameter int unsigned SlotW = 2
) (
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic                        clear,
    input  logic                        mesh_on,
    input  logic                        wr_en,
    input  logic       [     SlotW-1:0] wr_slot,
    input  logic       [MESH_IDX_W-1:0] wr_col,
    input  mesh_vert_t                  wr_data,
    input  logic                        done_en,
    input  logic       [     SlotW-1:0] done_slot,
    input  logic                        done_err,
    input  logic                        coord_rd_en,
    input  logic       [MESH_IDX_W-1:0] coord_rd_row,
    input  logic       [MESH_IDX_W-1:0] coord_rd_col,
    output mesh_vert_t                  coord_rd_top,
    output mesh_vert_t                  coord_rd_bottom,
    input  logic                        scan_rd_en,
    input  logic       [MESH_IDX_W-1:0] scan_rd_row,
    input  logic       [MESH_IDX_W-1:0] scan_rd_col,
    output mesh_vert_t                  scan_rd_top,
    output mesh_vert_t                  scan_rd_bottom
);

  // Vertex row i sits in bank i[0], slot i[1], so the two rows of one cell
  // are always in opposite banks. The scan port has its own copy of both
  // banks, written together with the coordinate copy.
  //
  // Columns 0 to 63 fill a 128-word bank exactly. Column 64 is kept in a
  // separate two-word array per bank, because a 130-word bank would take
  // twice the macros for two extra words.
  localparam int unsigned RowSlots = 2 ** SlotW;
  localparam int unsigned BankSlots = RowSlots / 2;
  localparam int unsigned ColW = $clog2(MESH_CELLS);
  localparam int unsigned BankDepth = BankSlots * MESH_CELLS;
  localparam int unsigned BankAddrW = $clog2(BankDepth);
  localparam int unsigned NumPorts = 2;
  localparam int unsigned PortCoord = 0;
  localparam int unsigned PortScan = 1;
  localparam int unsigned NumBanks = 2;

  typedef logic [BankAddrW-1:0] bank_addr_t;

  // ==========================================================================
  // Row error flags
  // ==========================================================================
  logic [RowSlots-1:0] slot_err;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      slot_err <= '0;
    end else if (done_en) begin
      slot_err[done_slot] <= done_err;
    end
  end

  // ==========================================================================
  // Write side
  // ==========================================================================
  logic       wr_edge;
  bank_addr_t wr_addr;

  assign wr_edge = wr_col[ColW];
  assign wr_addr = {wr_slot[1], wr_col[ColW-1:0]};

  // ==========================================================================
  // Read ports
  // ==========================================================================
  logic       [NumPorts-1:0]                 rd_en;
  logic       [NumPorts-1:0][MESH_IDX_W-1:0] rd_row;
  logic       [NumPorts-1:0][MESH_IDX_W-1:0] rd_col;
  mesh_vert_t [NumPorts-1:0]                 rd_top;
  mesh_vert_t [NumPorts-1:0]                 rd_bottom;

  assign rd_en[PortCoord]  = coord_rd_en;
  assign rd_row[PortCoord] = coord_rd_row;
  assign rd_col[PortCoord] = coord_rd_col;
  assign rd_en[PortScan]   = scan_rd_en;
  assign rd_row[PortScan]  = scan_rd_row;
  assign rd_col[PortScan]  = scan_rd_col;

  assign coord_rd_top      = rd_top[PortCoord];
  assign coord_rd_bottom   = rd_bottom[PortCoord];
  assign scan_rd_top       = rd_top[PortScan];
  assign scan_rd_bottom    = rd_bottom[PortScan];

  for (genvar p = 0; p < NumPorts; p++) begin : g_port
    logic       [   SlotW-1:0] row_below;
    logic       [NumBanks-1:0] bank_slot;
    mesh_vert_t [NumBanks-1:0] bank_data;
    logic                      swap_q;
    logic                      edge_q;
    logic                      top_zero_q;
    logic                      bottom_zero_q;

    assign row_below    = rd_row[p][SlotW-1:0] + 1'b1;
    assign bank_slot[0] = rd_row[p][0] ? row_below[1] : rd_row[p][1];
    assign bank_slot[1] = rd_row[p][0] ? rd_row[p][1] : row_below[1];

    for (genvar b = 0; b < NumBanks; b++) begin : g_bank
      logic       bank_we;
      mesh_vert_t main_data;
      mesh_vert_t edge_data;

      assign bank_we = wr_en && (wr_slot[0] == 1'(b));

      pa_ram_1r1w #(
          .DEPTH(BankDepth),
          .WIDTH(MESH_VERT_W)
      ) u_main (
          .clk  (clk),
          .we   (bank_we && !wr_edge),
          .waddr(wr_addr),
          .wdata(wr_data),
          .re   (rd_en[p]),
          .raddr({bank_slot[b], rd_col[p][ColW-1:0]}),
          .rdata(main_data)
      );

      pa_ram_1r1w #(
          .DEPTH(BankSlots),
          .WIDTH(MESH_VERT_W)
      ) u_edge (
          .clk  (clk),
          .we   (bank_we && wr_edge),
          .waddr(wr_slot[1]),
          .wdata(wr_data),
          .re   (rd_en[p]),
          .raddr(bank_slot[b]),
          .rdata(edge_data)
      );

      assign bank_data[b] = edge_q ? edge_data : main_data;
    end

    // Zero rows that failed to read, and every row with the mesh off
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        swap_q        <= 1'b0;
        edge_q        <= 1'b0;
        top_zero_q    <= 1'b1;
        bottom_zero_q <= 1'b1;
      end else if (rd_en[p]) begin
        swap_q        <= rd_row[p][0];
        edge_q        <= rd_col[p][ColW];
        top_zero_q    <= !mesh_on || slot_err[rd_row[p][SlotW-1:0]];
        bottom_zero_q <= !mesh_on || slot_err[row_below];
      end
    end

    assign rd_top[p]    = top_zero_q ? '0 : bank_data[swap_q];
    assign rd_bottom[p] = bottom_zero_q ? '0 : bank_data[!swap_q];
  end

endmodule
