// ============================================================================
// pa_fill_ring.sv : in-order fill buffer for tile beats
// ============================================================================

module pa_fill_ring
  import pa_pkg::*;
#(
    parameter int unsigned ENTRIES = FILL_RING_ENTRIES
) (
    input  logic              clk,
    input  logic              rst_n,
    input  logic              flush,
    input  logic              abort,
           pa_fill_req_if.dst fill_req,
           pa_hdr_if.ring     hdr,
           pa_rd_if.mon       tile_rsp,
           pa_ring_if.ring    ring,
    output logic              evt_tile_err
);

  localparam int unsigned Entries = ENTRIES;
  localparam int unsigned EntryWidth = $clog2(Entries);
  localparam int unsigned CountWidth = $clog2(Entries + 1);
  localparam int unsigned BeatWidth = $clog2(SECTORS_PER_TILE);
  localparam int unsigned RamDepth = Entries * SECTORS_PER_TILE;

  typedef logic [EntryWidth-1:0] entry_t;

  function automatic entry_t next_entry(input entry_t entry);
    return (entry == entry_t'(Entries - 1)) ? '0 : entry + 1'b1;
  endfunction

  // ==========================================================================
  // Entry state
  // ==========================================================================
  entry_t                     alloc_ptr;
  entry_t                     head_ptr;
  logic      [CountWidth-1:0] used;
  logic      [   Entries-1:0] complete;
  logic      [   Entries-1:0] hdr_err;
  logic      [   Entries-1:0] rd_err;
  logic      [ BeatWidth-1:0] beat_count[Entries];
  tile_hdr_t                  entry_hdr [Entries];
  logic      [    SLOT_W-1:0] entry_slot[Entries];

  logic                       has_room;
  logic                       alloc;
  logic                       pop;
  entry_t                     rsp_entry;
  logic                       rsp_fail;

  // ==========================================================================
  // Allocation
  // ==========================================================================
  // While the frame is aborted, requests are taken and discarded.
  assign has_room          = used != CountWidth'(Entries);
  assign hdr.lk_valid      = fill_req.valid && has_room && !abort && !flush;
  assign hdr.lk_entry      = alloc_ptr;
  assign hdr.lk_tx         = fill_req.data.tx;
  assign hdr.lk_ty         = fill_req.data.ty;
  assign fill_req.ready    = rst_n && !flush && (abort || (has_room && hdr.lk_ready));
  assign alloc             = hdr.lk_valid && hdr.lk_ready;

  // ==========================================================================
  // Tile beats
  // ==========================================================================
  assign rsp_entry         = entry_t'(tile_rsp.rsp_tag);
  assign rsp_fail          = rd_err[rsp_entry] || tile_rsp.rsp_err;
  assign evt_tile_err      = tile_rsp.rsp_valid && tile_rsp.rsp_last && rsp_fail;

  // ==========================================================================
  // Release
  // ==========================================================================
  assign pop               = ring.head_pop;

  assign ring.head_valid   = (used != '0) && complete[head_ptr] && !abort;
  assign ring.head_hdr     = entry_hdr[head_ptr];
  assign ring.head_hdr_err = hdr_err[head_ptr];
  assign ring.head_rd_err  = rd_err[head_ptr];
  assign ring.head_slot    = entry_slot[head_ptr];

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      alloc_ptr <= '0;
      head_ptr  <= '0;
      used      <= '0;
      complete  <= '0;
      hdr_err   <= '0;
      rd_err    <= '0;
      for (int e = 0; e < Entries; e++) begin
        beat_count[e] <= '0;
      end
    end else begin
      if (alloc) begin
        alloc_ptr             <= next_entry(alloc_ptr);
        complete[alloc_ptr]   <= 1'b0;
        hdr_err[alloc_ptr]    <= 1'b0;
        rd_err[alloc_ptr]     <= 1'b0;
        beat_count[alloc_ptr] <= '0;
      end

      if (hdr.res_valid && hdr.res_err) begin
        complete[hdr.res_entry] <= 1'b1;
        hdr_err[hdr.res_entry]  <= 1'b1;
      end

      if (tile_rsp.rsp_valid) begin
        beat_count[rsp_entry] <= beat_count[rsp_entry] + 1'b1;
        rd_err[rsp_entry]     <= rsp_fail;
        if (tile_rsp.rsp_last) begin
          complete[rsp_entry] <= 1'b1;
        end
      end

      if (pop) begin
        head_ptr <= next_entry(head_ptr);
      end

      used <= used + CountWidth'(alloc) - CountWidth'(pop);
    end
  end

  always_ff @(posedge clk) begin
    if (alloc) begin
      entry_slot[alloc_ptr] <= fill_req.data.slot;
    end
    if (hdr.res_valid) begin
      entry_hdr[hdr.res_entry] <= hdr.res_hdr;
    end
  end

  // ==========================================================================
  // Beat store
  // ==========================================================================
  pa_ram_1r1w #(
      .DEPTH(RamDepth),
      .WIDTH(AXI_DATA_W)
  ) u_ram (
      .clk  (clk),
      .we   (tile_rsp.rsp_valid),
      .waddr({rsp_entry, beat_count[rsp_entry]}),
      .wdata(tile_rsp.rsp_data),
      .re   (ring.rd_en),
      .raddr({head_ptr, ring.rd_beat}),
      .rdata(ring.rd_data)
  );

  // verilator lint_off UNUSEDSIGNAL
  // Tickets arrive in strict order, so the decoder counts them itself.
  logic unused_ticket;
  assign unused_ticket = ^fill_req.data.ticket;
  // verilator lint_on UNUSEDSIGNAL

endmodule
