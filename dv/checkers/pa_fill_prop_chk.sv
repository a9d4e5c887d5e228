// ============================================================================
// pa_fill_prop_chk.sv : tile reads and fill ring completion properties
// ============================================================================

module pa_fill_prop_chk
  import pa_pkg::*;
#(
    parameter int unsigned ENTRIES    = FILL_RING_ENTRIES,
    parameter int unsigned SLOT_TAG_W = SLOT_W
) (
    input logic                       clk,
    input logic                       rst_n,
    input logic                       flush,
    input logic [    NUM_CLIENTS-1:0] rd_grant,
    input logic [    2**AXI_ID_W-1:0] rd_open,
    input logic                       arvalid,
    input logic                       arready,
    input logic [       AXI_ID_W-1:0] arid,
    input logic [      AXI_LEN_W-1:0] arlen,
    input logic                       rvalid,
    input logic                       rready,
    input logic [       AXI_ID_W-1:0] rid,
    input logic                       rlast,
    input logic                       tile_valid,
    input logic [       RD_TAG_W-1:0] tile_tag,
    input logic                       tile_last,
    input logic                       alloc,
    input logic [$clog2(ENTRIES)-1:0] alloc_entry,
    input logic [     SLOT_TAG_W-1:0] alloc_slot,
    input logic                       res_valid,
    input logic [$clog2(ENTRIES)-1:0] res_entry,
    input logic                       res_err,
    input logic                       pop,
    input logic [     SLOT_TAG_W-1:0] pop_slot
);

  localparam int unsigned EntryW = $clog2(ENTRIES);
  localparam int unsigned BeatW = $clog2(MAX_TILE_BEATS);

  typedef logic [EntryW-1:0] entry_t;
  typedef logic [BeatW-1:0] beat_t;

  typedef enum logic [1:0] {
    ENTRY_FREE    = 2'd0,
    ENTRY_WAITING = 2'd1,
    ENTRY_DONE    = 2'd2
  } entry_state_e;

  // ==========================================================================
  // Tile reads
  // ==========================================================================
  // A tile read uses the ID of its ring entry. It is open from its address
  // until its last beat reaches the ring, and returned once the subordinate
  // has sent that beat. A returned read reaches the ring within two clocks.
  logic   [ENTRIES-1:0] open;
  logic   [ENTRIES-1:0] returned;
  beat_t                read_len      [ENTRIES];
  beat_t                beats_in      [ENTRIES];
  logic   [ENTRIES-1:0] waited;
  logic   [ENTRIES-1:0] late;
  logic                 tile_ar;
  logic                 tile_r;
  logic                 tile_in_range;
  entry_t               ar_entry;
  entry_t               r_entry;
  entry_t               beat_entry;

  assign tile_ar       = arvalid && arready && arid < AXI_ID_W'(TILE_ID_BASE + TILE_IDS);
  assign tile_r        = rvalid && rready && rid < AXI_ID_W'(TILE_ID_BASE + TILE_IDS);
  assign tile_in_range = arid < AXI_ID_W'(ENTRIES);
  assign ar_entry      = entry_t'(arid);
  assign r_entry       = entry_t'(rid);
  assign beat_entry    = entry_t'(tile_tag);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      open     <= '0;
      returned <= '0;
      waited   <= '0;
      late     <= '0;
    end else begin
      for (int e = 0; e < ENTRIES; e++) begin
        logic pending;
        pending = open[e] && returned[e] && !(tile_valid && tile_last && beat_entry == entry_t'(e));
        waited[e] <= pending;
        late[e]   <= pending && waited[e];
      end
      if (tile_r && rlast) begin
        returned[r_entry] <= 1'b1;
      end
      if (tile_valid && tile_last) begin
        open[beat_entry]     <= 1'b0;
        returned[beat_entry] <= 1'b0;
      end
      if (tile_ar) begin
        open[ar_entry]     <= 1'b1;
        returned[ar_entry] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (tile_ar) begin
      read_len[ar_entry] <= beat_t'(arlen);
      beats_in[ar_entry] <= '0;
    end
    if (tile_valid) begin
      beats_in[beat_entry] <= beats_in[beat_entry] + 1'b1;
    end
  end

  // ==========================================================================
  // Ring entries
  // ==========================================================================
  // Entries complete by their last beat or by a header error, and leave the
  // ring in the order in which they were allocated.
  entry_state_e                  state       [ENTRIES];
  logic         [SLOT_TAG_W-1:0] entry_slot  [ENTRIES];
  entry_t                        order       [ENTRIES];
  entry_t                        alloc_count;
  entry_t                        pop_count;
  logic         [      EntryW:0] held;
  entry_t                        pop_entry;

  function automatic entry_t next(input entry_t value);
    return (value == entry_t'(ENTRIES - 1)) ? '0 : value + 1'b1;
  endfunction

  assign pop_entry = order[pop_count];

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      for (int e = 0; e < ENTRIES; e++) begin
        state[e] <= ENTRY_FREE;
      end
      alloc_count <= '0;
      pop_count   <= '0;
      held        <= '0;
    end else begin
      if (res_valid && res_err) begin
        state[res_entry] <= ENTRY_DONE;
      end
      if (tile_valid && tile_last) begin
        state[beat_entry] <= ENTRY_DONE;
      end
      if (pop) begin
        state[pop_entry] <= ENTRY_FREE;
        pop_count        <= next(pop_count);
      end
      if (alloc) begin
        state[alloc_entry] <= ENTRY_WAITING;
        order[alloc_count] <= alloc_entry;
        alloc_count        <= next(alloc_count);
      end
      held <= held + (EntryW + 1)'(alloc) - (EntryW + 1)'(pop);
    end
  end

  always_ff @(posedge clk) begin
    if (alloc) begin
      entry_slot[alloc_entry] <= alloc_slot;
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================
  logic ok_id_free;
  logic ok_beat_owned;
  logic ok_last_once;
  logic ok_returned;
  logic ok_alloc_free;
  logic ok_result_waiting;
  logic ok_pop_order;
  logic ok_flush_quiet;

  assign ok_id_free = !tile_ar || (tile_in_range && !open[ar_entry]);
  assign ok_beat_owned = !tile_valid || (tile_tag < RD_TAG_W'(ENTRIES) && open[beat_entry] &&
      state[beat_entry] == ENTRY_WAITING);
  assign ok_last_once = !tile_valid ||
      (tile_last == (beats_in[beat_entry] == read_len[beat_entry])) &&
      (!tile_last || returned[beat_entry]);
  assign ok_returned = late == '0;
  assign ok_alloc_free = !alloc || state[alloc_entry] == ENTRY_FREE;
  assign ok_result_waiting = !res_valid || state[res_entry] == ENTRY_WAITING;
  assign ok_pop_order = !pop || (held != '0 && state[pop_entry] == ENTRY_DONE &&
      pop_slot == entry_slot[pop_entry]);

  // The flush clears the ring and the header cache, so a read granted or
  // still open in that clock would return into the next frame. The formal
  // harness holds the flush low, so this one runs in simulation only.
  assign ok_flush_quiet = !flush || (rd_grant == '0 && rd_open == '0);

`ifdef FORMAL
  always_comb begin
    if (rst_n && !flush) begin
      a_tile_id_free : assert (ok_id_free);
      a_tile_beat_owned : assert (ok_beat_owned);
      a_tile_last_once : assert (ok_last_once);
      a_tile_returned : assert (ok_returned);
      a_entry_alloc_free : assert (ok_alloc_free);
      a_entry_result_waiting : assert (ok_result_waiting);
      a_entry_pop_order : assert (ok_pop_order);
    end
  end
`else
  a_tile_id_free :
  assert property (@(posedge clk) disable iff (!rst_n || flush) ok_id_free)
  else $error("fill path: tile ID %0d issued while open", arid);

  a_tile_beat_owned :
  assert property (@(posedge clk) disable iff (!rst_n || flush) ok_beat_owned)
  else $error("fill path: beat for tag %0d with no read open", tile_tag);

  a_tile_last_once :
  assert property (@(posedge clk) disable iff (!rst_n || flush) ok_last_once)
  else $error("fill path: tag %0d delivered its last beat out of place", tile_tag);

  a_tile_returned :
  assert property (@(posedge clk) disable iff (!rst_n || flush) ok_returned)
  else $error("fill path: a returned tile read did not reach the ring");

  a_entry_alloc_free :
  assert property (@(posedge clk) disable iff (!rst_n || flush) ok_alloc_free)
  else $error("fill path: ring entry %0d allocated while in use", alloc_entry);

  a_entry_result_waiting :
  assert property (@(posedge clk) disable iff (!rst_n || flush) ok_result_waiting)
  else $error("fill path: header result for ring entry %0d not waiting", res_entry);

  a_entry_pop_order :
  assert property (@(posedge clk) disable iff (!rst_n || flush) ok_pop_order)
  else $error("fill path: ring entry %0d left out of ticket order", pop_entry);

  a_flush_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) ok_flush_quiet)
  else $error("fill path: flush with read grant %b and IDs open %h", rd_grant, rd_open);
`endif

endmodule
