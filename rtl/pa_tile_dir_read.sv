// ============================================================================
// pa_tile_dir_read.sv : tag match and victim choice of one set
// ============================================================================

module pa_tile_dir_read
  import pa_pkg::*;
  import pa_cache_pkg::*;
(
    input  dir_slot_t [CACHE_WAYS-1:0] ways,
    input  way_t                       newest,
    input  tag_t                       tag,
    input  stamp_t                     recent_floor,
    input  seq_t                       retired,
    input  logic                       exclude_valid,
    input  way_t                       exclude_way,
    output logic      [CACHE_WAYS-1:0] hit_ways,
    output way_t                       hit_way,
    output logic                       victim_found,
    output way_t                       victim,
    output logic                       victim_prefetched,
    output logic                       victim_live,
    output seq_t      [           1:0] pin_parts
);

  localparam int unsigned PinPairs = CACHE_WAYS / 2;

  typedef logic [CACHE_WAYS-1:0] way_mask_t;

  // The newest-pin tree takes two levels here and two in the write stage,
  // which holds for 8 ways.
  if (CACHE_WAYS != 8) begin : g_bad_ways
    $error("pa_tile_dir_read needs 8 ways for its newest-pin tree");
  end

  function automatic seq_t newer(seq_t a, seq_t b);
    return (a > b) ? a : b;
  endfunction

  // ==========================================================================
  // Tag match
  // ==========================================================================
  always_comb begin
    for (int w = 0; w < CACHE_WAYS; w++) begin
      hit_ways[w] = (ways[w].state != SLOT_INVALID) && (ways[w].tag == tag);
    end
    hit_way = '0;
    for (int w = CACHE_WAYS - 1; w >= 0; w--) begin
      if (hit_ways[w]) begin
        hit_way = way_t'(w);
      end
    end
  end

  // ==========================================================================
  // Newest pin
  // ==========================================================================
  seq_t [CACHE_WAYS-1:0] pin_live;
  seq_t [  PinPairs-1:0] pin_pairs;

  always_comb begin
    for (int w = 0; w < CACHE_WAYS; w++) begin
      pin_live[w] = ways[w].pin_valid ? ways[w].pin : '0;
    end
    for (int p = 0; p < PinPairs; p++) begin
      pin_pairs[p] = newer(pin_live[2*p], pin_live[2*p+1]);
    end
    for (int q = 0; q < 2; q++) begin
      pin_parts[q] = newer(pin_pairs[2*q], pin_pairs[2*q+1]);
    end
  end

  // ==========================================================================
  // Victim
  // ==========================================================================
  // Least recently touched eligible way. When every eligible way was
  // touched in this line or the last, the set holds more live tiles than
  // ways, and the newest allocation is replaced to keep the older ones,
  // unless it is a prefetched tile that demand has not reached yet.
  // The way that the write stage hits in this clock is excluded, because
  // its pin and HELD are written only at the end of the clock.
  way_mask_t invalid;
  way_mask_t recent;
  way_mask_t eligible;
  way_mask_t victim_vec;

  always_comb begin
    way_mask_t lru;
    logic      crowded;
    for (int w = 0; w < CACHE_WAYS; w++) begin
      invalid[w] = ways[w].state == SLOT_INVALID;
      recent[w] = ways[w].stamp >= recent_floor;
      eligible[w] = invalid[w] || ((ways[w].state != SLOT_PENDING) && !ways[w].held
          && !(ways[w].pin_valid && (ways[w].pin >= retired)));
    end
    if (exclude_valid) begin
      eligible[exclude_way] = 1'b0;
    end

    lru     = '0;
    crowded = 1'b1;
    for (int w = 0; w < CACHE_WAYS; w++) begin
      lru[w] = eligible[w];
      for (int v = 0; v < CACHE_WAYS; v++) begin
        if ((v != w) && eligible[v] && ((ways[v].stamp < ways[w].stamp)
            || ((ways[v].stamp == ways[w].stamp) && (v < w)))) begin
          lru[w] = 1'b0;
        end
      end
      if (eligible[w] && !recent[w]) begin
        crowded = 1'b0;
      end
    end

    if ((eligible & invalid) != '0) begin
      victim_vec = eligible & invalid & ~((eligible & invalid) - 1'b1);
    end else if (crowded && eligible[newest] && !ways[newest].pref) begin
      victim_vec = way_mask_t'(1) << newest;
    end else begin
      victim_vec = lru;
    end

    victim = '0;
    for (int w = 0; w < CACHE_WAYS; w++) begin
      if (victim_vec[w]) begin
        victim = way_t'(w);
      end
    end
  end

  assign victim_found      = eligible != '0;
  assign victim_prefetched = !invalid[victim] && ways[victim].pref;
  assign victim_live       = !invalid[victim] && recent[victim];

endmodule
