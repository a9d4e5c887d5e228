// ============================================================================
// pa_tile_dir_way.sv : slots of one way of a directory half and their copy
// ============================================================================

// Holds one way of every set. The way is a port rather than a parameter, so
// that the ways of a half are one module. Later writes in each block take
// priority: an allocation over a hit, a hit over a table write-back, and an
// allocation over a completion. A completion and an allocation never meet
// on one slot.
module pa_tile_dir_way
  import pa_pkg::*;
  import pa_cache_pkg::*;
(
    input logic              clk,
    input logic              rst_n,
          pa_dir_slot_if.way writes,
    input logic              flush,
    input way_t              way,

    // ========================================================================
    // Set select and copy
    // ========================================================================
    input  logic      select_valid,
    input  set_t      select_set,
    output dir_slot_t read_way,

    // ========================================================================
    // Slot arrays of this way, for the checkers
    // ========================================================================
    output slot_state_e [CACHE_SETS-1:0] st_state,
    output logic        [CACHE_SETS-1:0] st_pin_valid,
    output logic        [CACHE_SETS-1:0] st_held,
    output logic        [CACHE_SETS-1:0] st_pref,
    output tag_t        [CACHE_SETS-1:0] st_tag,
    output ticket_t     [CACHE_SETS-1:0] st_ticket,
    output seq_t        [CACHE_SETS-1:0] st_pin,
    output stamp_t      [CACHE_SETS-1:0] st_stamp,
    output logic        [CACHE_SETS-1:0] st_pf_fill
);

  // Kept in flops rather than RAM: a flush clears every slot in one clock,
  // and the write stage, a table write-back and a fill completion update
  // three different slots in the same clock.
  logic done_here;
  logic writeback_here;
  logic hit_here;
  logic alloc_here;

  assign done_here      = writes.done_valid && (writes.done_way == way);
  assign writeback_here = writes.writeback_valid && (writes.writeback_way == way);
  assign hit_here       = writes.hit_valid && (writes.hit_way == way);
  assign alloc_here     = writes.alloc_valid && (writes.alloc_way == way);

  // ==========================================================================
  // Set select
  // ==========================================================================
  dir_slot_t selected;

  assign selected = '{
          state: st_state[select_set],
          tag: st_tag[select_set],
          ticket: st_ticket[select_set],
          pin: st_pin[select_set],
          stamp: st_stamp[select_set],
          pin_valid: st_pin_valid[select_set],
          held: st_held[select_set],
          pref: st_pref[select_set],
          pf_fill: st_pf_fill[select_set]
      };

  // ==========================================================================
  // Copy
  // ==========================================================================
  dir_slot_t copy_next;

  always_comb begin
    copy_next = select_valid ? selected : read_way;
    if (writes.copy_done && (writes.done_way == way)) begin
      copy_next.state = writes.done_error ? SLOT_ERROR : SLOT_VALID;
    end
    if (writes.copy_writeback && (writes.writeback_way == way)) begin
      copy_next.pin_valid = 1'b1;
      copy_next.held      = 1'b0;
      copy_next.pin       = writes.writeback_seq;
      copy_next.stamp     = writes.writeback_stamp;
    end
    if (writes.copy_hit && (writes.hit_way == way)) begin
      copy_next.stamp = writes.write_stamp;
      if (writes.write_demand) begin
        copy_next.pin_valid = 1'b1;
        copy_next.held      = 1'b1;
        copy_next.pref      = 1'b0;
        copy_next.pin       = writes.write_seq;
      end
    end
    if (writes.copy_alloc && (writes.alloc_way == way)) begin
      copy_next.state     = SLOT_PENDING;
      copy_next.tag       = writes.write_tag;
      copy_next.ticket    = writes.alloc_ticket;
      copy_next.pin_valid = writes.write_demand;
      copy_next.held      = writes.write_demand;
      copy_next.pref      = writes.write_prefetch;
      copy_next.pf_fill   = writes.write_prefetch;
      copy_next.stamp     = writes.write_stamp;
      if (writes.write_demand) begin
        copy_next.pin = writes.write_seq;
      end
    end
  end

  // The copy is cleared with the arrays at a flush
  always_ff @(posedge clk) begin
    read_way <= copy_next;
    if (!rst_n || flush) begin
      read_way.state     <= SLOT_INVALID;
      read_way.pin_valid <= 1'b0;
      read_way.held      <= 1'b0;
      read_way.pref      <= 1'b0;
    end
  end

  // ==========================================================================
  // Slot update
  // ==========================================================================
  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      for (int s = 0; s < CACHE_SETS; s++) begin
        st_state[s]     <= SLOT_INVALID;
        st_pin_valid[s] <= 1'b0;
        st_held[s]      <= 1'b0;
        st_pref[s]      <= 1'b0;
      end
    end else begin
      if (done_here) begin
        st_state[writes.done_set] <= writes.done_error ? SLOT_ERROR : SLOT_VALID;
      end

      if (writeback_here) begin
        st_pin_valid[writes.writeback_set] <= 1'b1;
        st_held[writes.writeback_set]      <= 1'b0;
      end

      if (hit_here && writes.write_demand) begin
        st_pin_valid[writes.write_set] <= 1'b1;
        st_held[writes.write_set]      <= 1'b1;
        st_pref[writes.write_set]      <= 1'b0;
      end

      if (alloc_here) begin
        st_state[writes.write_set]     <= SLOT_PENDING;
        st_pin_valid[writes.write_set] <= writes.write_demand;
        st_held[writes.write_set]      <= writes.write_demand;
        st_pref[writes.write_set]      <= writes.write_prefetch;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (writeback_here) begin
      st_pin[writes.writeback_set]   <= writes.writeback_seq;
      st_stamp[writes.writeback_set] <= writes.writeback_stamp;
    end

    if (hit_here) begin
      st_stamp[writes.write_set] <= writes.write_stamp;
      if (writes.write_demand) begin
        st_pin[writes.write_set] <= writes.write_seq;
      end
    end

    if (alloc_here) begin
      st_tag[writes.write_set]     <= writes.write_tag;
      st_ticket[writes.write_set]  <= writes.alloc_ticket;
      st_pf_fill[writes.write_set] <= writes.write_prefetch;
      st_stamp[writes.write_set]   <= writes.write_stamp;
      if (writes.write_demand) begin
        st_pin[writes.write_set] <= writes.write_seq;
      end
    end
  end

endmodule
