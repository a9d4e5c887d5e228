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
    input slot_state_e                                  st_state    [CACHE_SETS][CACHE_WAYS],
    input tag_t        [CACHE_SETS-1:0][CACHE_WAYS-1:0] st_tag,
    input seq_t        [CACHE_SETS-1:0][CACHE_WAYS-1:0] st_pin,
    input logic                                         st_pin_valid[CACHE_SETS][CACHE_WAYS],
    input logic                                         st_held     [CACHE_SETS][CACHE_WAYS],
    input logic                                         done_here,
    input set_t                                         done_set,
    input way_t                                         done_way,
    input ticket_t                                      done_ticket,
    input ticket_t     [CACHE_SETS-1:0][CACHE_WAYS-1:0] st_ticket
);

  // ==========================================================================
  // Victim
  // ==========================================================================
  a_victim_not_pending :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      do_alloc |-> st_state[w_set][victim] != SLOT_PENDING)
  else $error("dir half %0d: pending slot %0d/%0d chosen as victim", HALF, w_set, victim);

  a_victim_not_held :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      do_alloc |-> !st_held[w_set][victim])
  else $error("dir half %0d: held slot %0d/%0d chosen as victim", HALF, w_set, victim);

  a_victim_not_pinned :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      do_alloc |-> !(st_pin_valid[w_set][victim] && (st_pin[w_set][victim] >= retired)))
  else
    $error(
        "dir half %0d: slot %0d/%0d pinned to quad %0d chosen as victim at retire %0d",
        HALF,
        w_set,
        victim,
        st_pin[w_set][victim],
        retired
    );

  a_hit_holds_tile :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      do_hit |-> st_state[w_set][hit_way] != SLOT_INVALID && st_tag[w_set][hit_way] == w_tag)
  else
    $error("dir half %0d: lookup resolved to slot %0d/%0d without its tile", HALF, w_set, hit_way);

  // ==========================================================================
  // Pins never move back
  // ==========================================================================
  a_pin_write_back_rises :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      pin_here && st_pin_valid[pin_set][pin_way] |-> pin_seq >= st_pin[pin_set][pin_way])
  else
    $error(
        "dir half %0d: write-back lowers the pin of %0d/%0d from %0d to %0d",
        HALF,
        pin_set,
        pin_way,
        st_pin[pin_set][pin_way],
        pin_seq
    );

  a_pin_lookup_rises :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      do_hit && is_demand && st_pin_valid[w_set][hit_way] |-> w_seq >= st_pin[w_set][hit_way])
  else
    $error(
        "dir half %0d: lookup lowers the pin of %0d/%0d from %0d to %0d",
        HALF,
        w_set,
        hit_way,
        st_pin[w_set][hit_way],
        w_seq
    );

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
      done_here |-> st_state[done_set][done_way] == SLOT_PENDING
                    && st_ticket[done_set][done_way] == done_ticket)
  else
    $error(
        "dir half %0d: ticket %0d completed on slot %0d/%0d in state %0d",
        HALF,
        done_ticket,
        done_set,
        done_way,
        st_state[done_set][done_way]
    );

  // ==========================================================================
  // One way per tile
  // ==========================================================================
  always @(posedge clk) begin
    if (rst_n && !flush) begin
      for (int s = 0; s < CACHE_SETS; s++) begin
        for (int a = 0; a < CACHE_WAYS; a++) begin
          for (int b = a + 1; b < CACHE_WAYS; b++) begin
            a_unique_tag :
            assert (!(st_state[s][a] != SLOT_INVALID && st_state[s][b] != SLOT_INVALID
                      && st_tag[s][a] == st_tag[s][b]))
            else
              $error(
                  "dir half %0d: set %0d holds tag %h in ways %0d and %0d",
                  HALF,
                  s,
                  st_tag[s][a],
                  a,
                  b
              );
          end
        end
      end
    end
  end

endmodule
