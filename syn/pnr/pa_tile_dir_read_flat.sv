// ============================================================================
// pa_tile_dir_read_flat.sv : flat-port wrapper of the tag match and victim
// choice of one directory half
// ============================================================================

module pa_tile_dir_read_flat
  import pa_pkg::*;
  import pa_cache_pkg::*;
(
    input logic clk_core,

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

  // ==========================================================================
  // Tag match and victim choice
  // ==========================================================================
  pa_tile_dir_read u_read (
      .ways             (ways),
      .newest           (newest),
      .tag              (tag),
      .recent_floor     (recent_floor),
      .retired          (retired),
      .exclude_valid    (exclude_valid),
      .exclude_way      (exclude_way),
      .hit_ways         (hit_ways),
      .hit_way          (hit_way),
      .victim_found     (victim_found),
      .victim           (victim),
      .victim_prefetched(victim_prefetched),
      .victim_live      (victim_live),
      .pin_parts        (pin_parts)
  );

endmodule
