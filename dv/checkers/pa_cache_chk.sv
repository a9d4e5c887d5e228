// ============================================================================
// pa_cache_chk.sv : pins, holds and tickets across the cache units
// ============================================================================

module pa_cache_chk
  import pa_pkg::*;
  import pa_cache_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic flush,
    input logic abort,
    input logic rec_valid,
    input logic rec_ready,
    input quad_rec_t rec_data,
    input seq_t retired,
    input logic [CACHE_HALVES-1:0] alloc,
    input set_t [CACHE_HALVES-1:0] alloc_set,
    input way_t [CACHE_HALVES-1:0] alloc_way,
    input logic [CACHE_HALVES-1:0][RTT_ENTRIES-1:0] rtt_valid,
    input logic [CACHE_HALVES-1:0][RTT_ENTRIES-1:0] rtt_ready,
    input half_addr_t rtt_addr[CACHE_HALVES][RTT_ENTRIES],
    input logic held0[CACHE_SETS][CACHE_WAYS],
    input logic held1[CACHE_SETS][CACHE_WAYS],
    input slot_state_e state0[CACHE_SETS][CACHE_WAYS],
    input slot_state_e state1[CACHE_SETS][CACHE_WAYS],
    input logic pref0[CACHE_SETS][CACHE_WAYS],
    input logic pref1[CACHE_SETS][CACHE_WAYS],
    input logic [$clog2(CACHE_SLOTS+1)-1:0] pref_count,
    input ticket_t next_ticket,
    input ticket_t completed,
    input logic fill_valid,
    input logic fill_ready,
    input fill_req_t fill_data
);

  // ==========================================================================
  // Slots referenced by queued records
  // ==========================================================================
  // Independent of the pins: the newest pushed quad that names each slot.
  seq_t    pushed;
  seq_t    ref_seq  [CACHE_SLOTS];
  logic    ref_valid[CACHE_SLOTS];
  ticket_t fill_expect;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      pushed <= '0;
      for (int s = 0; s < CACHE_SLOTS; s++) begin
        ref_valid[s] <= 1'b0;
      end
    end else if (rec_valid && rec_ready && !abort) begin
      for (int c = 0; c < NUM_CH; c++) begin
        for (int r = 0; r < 2; r++) begin
          for (int k = 0; k < 2; k++) begin
            if (rec_data.win[c].need[r][k]) begin
              int slot;
              slot = int'({rec_data.win[c].col_parity ^ 1'(k), rec_data.win[c].addr[r][k]});
              ref_seq[slot]   <= pushed;
              ref_valid[slot] <= 1'b1;
            end
          end
        end
      end
      if (rec_data.last) begin
        pushed <= pushed + 1'b1;
      end
    end
  end

  for (genvar h = 0; h < CACHE_HALVES; h++) begin : g_half
    int slot;

    assign slot = int'({1'(h), alloc_set[h], alloc_way[h]});

    a_victim_unreferenced :
    assert property (@(posedge clk) disable iff (!rst_n || flush || abort)
        alloc[h] |-> !(ref_valid[slot] && ref_seq[slot] >= retired))
    else
      $error(
          "cache: victim slot %0d named by queued quad %0d, retire count %0d",
          slot,
          ref_seq[slot],
          retired
      );
  end

  // ==========================================================================
  // Table entries hold their slots
  // ==========================================================================
  always @(posedge clk) begin
    if (rst_n && !flush && !abort) begin
      for (int e = 0; e < RTT_ENTRIES; e++) begin
        if (rtt_valid[0][e] && rtt_ready[0][e]) begin
          a_entry_held0 :
          assert (held0[rtt_addr[0][e][HALF_ADDR_W-1:WAY_W]][rtt_addr[0][e][WAY_W-1:0]])
          else
            $error(
                "cache: table entry %0d of half 0 names slot %0d without its held bit",
                e,
                rtt_addr[0][e]
            );
        end
        if (rtt_valid[1][e] && rtt_ready[1][e]) begin
          a_entry_held1 :
          assert (held1[rtt_addr[1][e][HALF_ADDR_W-1:WAY_W]][rtt_addr[1][e][WAY_W-1:0]])
          else
            $error(
                "cache: table entry %0d of half 1 names slot %0d without its held bit",
                e,
                rtt_addr[1][e]
            );
        end
      end
    end
  end

  // ==========================================================================
  // Prefetched-unreferenced count
  // ==========================================================================
  // Counted over every slot once in 64 clocks and in the first clock of a
  // flush, because the full count is a large share of the simulation time.
  logic [5:0] count_phase;
  logic       flush_seen;

  always @(posedge clk) begin
    count_phase <= rst_n ? count_phase + 1'b1 : '0;
    flush_seen  <= rst_n && flush;
  end

  always @(posedge clk) begin
    if (rst_n && (count_phase == '0 || (flush && !flush_seen))) begin
      int flagged;
      flagged = 0;
      for (int s = 0; s < CACHE_SETS; s++) begin
        for (int w = 0; w < CACHE_WAYS; w++) begin
          flagged += int'(pref0[s][w] && state0[s][w] != SLOT_INVALID);
          flagged += int'(pref1[s][w] && state1[s][w] != SLOT_INVALID);
        end
      end
      a_pref_count :
      assert (flagged == int'(pref_count))
      else $error("cache: %0d prefetched slots counted as %0d", flagged, pref_count);
    end
  end

  // ==========================================================================
  // Tickets
  // ==========================================================================
  a_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      ticket_t'(next_ticket - completed) <= ticket_t'(CACHE_SLOTS))
  else $error("cache: %0d tickets in flight", ticket_t'(next_ticket - completed));

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      fill_expect <= '0;
    end else if (fill_valid && fill_ready) begin
      a_fill_order :
      assert (fill_data.ticket == fill_expect)
      else $error("cache: fill request ticket %0d, expected %0d", fill_data.ticket, fill_expect);
      fill_expect <= fill_expect + 1'b1;
    end
  end

  a_fill_held :
  assert property (@(posedge clk) disable iff (!rst_n || flush || abort)
      fill_valid && !fill_ready |=> fill_valid && $stable(
      fill_data
  ))
  else $error("cache: fill request withdrawn or changed before it was taken");

endmodule
