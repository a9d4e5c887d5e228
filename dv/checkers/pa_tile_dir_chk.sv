// ============================================================================
// pa_tile_dir_chk.sv : slot protocol checks of one directory half
// ============================================================================

module pa_tile_dir_chk
  import pa_pkg::*;
  import pa_cache_pkg::*;
#(
    parameter int unsigned HALF = 0
) (
    input logic                                         clk,
    input logic                                         rst_n,
    input logic                                         flush,
    input logic                                         do_alloc,
    input logic                                         do_hit,
    input logic                                         w_replay,
    input logic                                         is_debug,
    input set_t                                         w_set,
    input way_t                                         victim,
    input way_t                                         hit_way,
    input logic                                         is_demand,
    input seq_t                                         w_seq,
    input logic                                         pin_here,
    input set_t                                         pin_set,
    input way_t                                         pin_way,
    input seq_t                                         pin_seq,
    input tag_t                                         w_tag,
    input seq_t                                         retired,
    input slot_state_e                                  st_state      [CACHE_SETS][CACHE_WAYS],
    input tag_t        [CACHE_SETS-1:0][CACHE_WAYS-1:0] st_tag,
    input seq_t        [CACHE_SETS-1:0][CACHE_WAYS-1:0] st_pin,
    input logic                                         st_pin_valid  [CACHE_SETS][CACHE_WAYS],
    input logic                                         st_held       [CACHE_SETS][CACHE_WAYS],
    input logic                                         done_here,
    input set_t                                         done_set,
    input way_t                                         done_way,
    input ticket_t                                      done_ticket,
    input ticket_t     [CACHE_SETS-1:0][CACHE_WAYS-1:0] st_ticket,
    input stamp_t      [CACHE_SETS-1:0][CACHE_WAYS-1:0] st_stamp,
    input logic        [CACHE_SETS-1:0][CACHE_WAYS-1:0] st_pf_fill,
    input logic                                         st_pref       [CACHE_SETS][CACHE_WAYS],
    input way_t                                         st_newest     [CACHE_SETS],
    input logic                                         s_load,
    input set_t                                         r_set,
    input dir_slot_t   [CACHE_WAYS-1:0]                 r_way,
    input way_t                                         r_newest,
    input logic                                         w_valid,
    input logic                                         last_set_alloc,
    input logic                                         merge,
    input logic                                         drop,
    input logic        [  TILE_X_W-1:0]                 drop_tx,
    input logic        [  TILE_Y_W-1:0]                 drop_ty,
    input seq_t                                         drop_seq
);

  // ==========================================================================
  // Slots named in this clock
  // ==========================================================================
  // The properties take the named slots only, so that the simulator samples
  // a few fields rather than the whole arrays.
  dir_slot_t victim_slot;
  dir_slot_t hit_slot;
  dir_slot_t pin_slot;
  dir_slot_t done_slot;

  function automatic dir_slot_t slot_at(set_t s, way_t w);
    return
    '{
        state: st_state[s][w],
        tag: st_tag[s][w],
        ticket: st_ticket[s][w],
        pin: st_pin[s][w],
        stamp: st_stamp[s][w],
        pin_valid: st_pin_valid[s][w],
        held: st_held[s][w],
        pref: st_pref[s][w],
        pf_fill: st_pf_fill[s][w]
    }
    ;
  endfunction

  always_comb begin
    victim_slot = slot_at(w_set, victim);
    hit_slot    = slot_at(w_set, hit_way);
    pin_slot    = slot_at(pin_set, pin_way);
    done_slot   = slot_at(done_set, done_way);
  end

  // ==========================================================================
  // Victim
  // ==========================================================================
  a_victim_not_pending :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      do_alloc |-> victim_slot.state != SLOT_PENDING)
  else $error("dir half %0d: pending slot %0d/%0d chosen as victim", HALF, w_set, victim);

  a_victim_not_held :
  assert property (@(posedge clk) disable iff (!rst_n || flush) do_alloc |-> !victim_slot.held)
  else $error("dir half %0d: held slot %0d/%0d chosen as victim", HALF, w_set, victim);

  a_victim_not_pinned :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      do_alloc |-> !(victim_slot.pin_valid && (victim_slot.pin >= retired)))
  else
    $error(
        "dir half %0d: slot %0d/%0d pinned to quad %0d chosen as victim at retire %0d",
        HALF,
        w_set,
        victim,
        victim_slot.pin,
        retired
    );

  a_hit_holds_tile :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      do_hit |-> hit_slot.state != SLOT_INVALID && hit_slot.tag == w_tag)
  else
    $error("dir half %0d: lookup resolved to slot %0d/%0d without its tile", HALF, w_set, hit_way);

  // ==========================================================================
  // Pins never move back
  // ==========================================================================
  a_pin_write_back_rises :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      pin_here && pin_slot.pin_valid |-> pin_seq >= pin_slot.pin)
  else
    $error(
        "dir half %0d: write-back lowers the pin of %0d/%0d from %0d to %0d",
        HALF,
        pin_set,
        pin_way,
        pin_slot.pin,
        pin_seq
    );

  a_pin_lookup_rises :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      do_hit && is_demand && hit_slot.pin_valid |-> w_seq >= hit_slot.pin)
  else
    $error(
        "dir half %0d: lookup lowers the pin of %0d/%0d from %0d to %0d",
        HALF,
        w_set,
        hit_way,
        hit_slot.pin,
        w_seq
    );

  // A request of the set of the previous allocation was held in the read
  // stage unless it asks for the same tile
  a_no_stale_set :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      w_valid && !is_debug && last_set_alloc |-> merge)
  else $error("dir half %0d: set %0d decided from a read older than its allocation", HALF, w_set);

  a_one_outcome :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0({do_alloc, do_hit, w_replay}))
  else $error("dir half %0d: more than one outcome in the write stage", HALF);

  a_debug_no_write :
  assert property (@(posedge clk) disable iff (!rst_n) is_debug |-> !(do_alloc || do_hit))
  else $error("dir half %0d: debug read wrote a slot", HALF);

  // ==========================================================================
  // Completion
  // ==========================================================================
  a_done_on_pending :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      done_here |-> done_slot.state == SLOT_PENDING && done_slot.ticket == done_ticket)
  else
    $error(
        "dir half %0d: ticket %0d completed on slot %0d/%0d in state %0d",
        HALF,
        done_ticket,
        done_set,
        done_way,
        done_slot.state
    );

  // ==========================================================================
  // Read-stage copy
  // ==========================================================================
  // Once loaded, the registered set equals the slot arrays in every clock,
  // which holds only if every write of the select clock was forwarded.
  logic copy_live;

  always @(posedge clk) begin
    if (!rst_n) begin
      copy_live <= 1'b0;
    end else if (s_load) begin
      copy_live <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (rst_n && copy_live) begin
      a_copy_newest :
      assert (r_newest == st_newest[r_set])
      else
        $error(
            "dir half %0d: read-stage copy of set %0d has newest way %0d, the set %0d",
            HALF,
            r_set,
            r_newest,
            st_newest[r_set]
        );
      for (int w = 0; w < CACHE_WAYS; w++) begin
        dir_slot_t slot;
        slot = slot_at(r_set, way_t'(w));
        a_copy_way :
        assert (r_way[w] == slot)
        else
          $error(
              "dir half %0d: read-stage copy of slot %0d/%0d is %h, the slot %h",
              HALF,
              r_set,
              w,
              r_way[w],
              slot
          );
      end
    end
  end

  // ==========================================================================
  // Dropped prefetch report
  // ==========================================================================
  // A report follows its decision by one clock. It names the set decided on
  // and carries the newest pin of that set as the arrays held it in the
  // clock of the decision.
  seq_t set_newest_pin;
  seq_t decided_pin;
  set_t decided_set;
  set_t drop_set;

  assign drop_set = tile_set(drop_tx[HALF_W+:SET_W], drop_ty[SET_W-1:0]);

  always_comb begin
    set_newest_pin = '0;
    for (int w = 0; w < CACHE_WAYS; w++) begin
      if (st_pin_valid[w_set][w] && (st_pin[w_set][w] > set_newest_pin)) begin
        set_newest_pin = st_pin[w_set][w];
      end
    end
  end

  always @(posedge clk) begin
    decided_pin <= set_newest_pin;
    decided_set <= w_set;
  end

  a_drop_set :
  assert property (@(posedge clk) disable iff (!rst_n || flush) drop |-> drop_set == decided_set)
  else
    $error(
        "dir half %0d: drop of tile (%0d, %0d) decided in set %0d",
        HALF,
        drop_tx,
        drop_ty,
        decided_set
    );

  a_drop_newest_pin :
  assert property (@(posedge clk) disable iff (!rst_n || flush) drop |-> drop_seq == decided_pin)
  else
    $error(
        "dir half %0d: drop of tile (%0d, %0d) reports pin %0d, the newest of set %0d is %0d",
        HALF,
        drop_tx,
        drop_ty,
        drop_seq,
        decided_set,
        decided_pin
    );

  // ==========================================================================
  // One way per tile
  // ==========================================================================
  // Only an allocation can put a second copy of a tile into a set, so the set
  // allocated in the previous clock is the one checked.
  logic check_valid;
  set_t check_set;

  always @(posedge clk) begin
    check_valid <= rst_n && !flush && do_alloc;
    check_set   <= w_set;
    if (rst_n && !flush && check_valid) begin
      logic duplicate;
      way_t first;
      way_t second;
      duplicate = 1'b0;
      first     = '0;
      second    = '0;
      for (int a = 0; a < CACHE_WAYS; a++) begin
        for (int b = a + 1; b < CACHE_WAYS; b++) begin
          if (!duplicate && st_state[check_set][a] != SLOT_INVALID
              && st_state[check_set][b] != SLOT_INVALID
              && st_tag[check_set][a] == st_tag[check_set][b]) begin
            duplicate = 1'b1;
            first     = way_t'(a);
            second    = way_t'(b);
          end
        end
      end
      a_unique_tag :
      assert (!duplicate)
      else
        $error(
            "dir half %0d: set %0d holds tag %h in ways %0d and %0d",
            HALF,
            check_set,
            st_tag[check_set][first],
            first,
            second
        );
    end
  end

endmodule
