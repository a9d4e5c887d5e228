// ============================================================================
// pa_dir_slot_if.sv : slot writes of one clock in a directory half
// ============================================================================

// The half drives the writes and the set select of its slots drives the
// copy flags. Every way receives all of them.
interface pa_dir_slot_if;
  import pa_cache_pkg::*;

  // Fill completion
  logic    done_valid;
  set_t    done_set;
  way_t    done_way;
  logic    done_error;

  // Table write-back
  logic    writeback_valid;
  set_t    writeback_set;
  way_t    writeback_way;
  seq_t    writeback_seq;
  stamp_t  writeback_stamp;

  // Request of the write stage
  set_t    write_set;
  tag_t    write_tag;
  seq_t    write_seq;
  stamp_t  write_stamp;
  logic    write_demand;
  logic    write_prefetch;

  // Hit and allocation
  logic    hit_valid;
  way_t    hit_way;
  logic    alloc_valid;
  way_t    alloc_way;
  ticket_t alloc_ticket;

  // Writes that fall in the set taken by the copy
  logic    copy_done;
  logic    copy_writeback;
  logic    copy_hit;
  logic    copy_alloc;

  modport way(
      input done_valid,
      input done_set,
      input done_way,
      input done_error,
      input writeback_valid,
      input writeback_set,
      input writeback_way,
      input writeback_seq,
      input writeback_stamp,
      input write_set,
      input write_tag,
      input write_seq,
      input write_stamp,
      input write_demand,
      input write_prefetch,
      input hit_valid,
      input hit_way,
      input alloc_valid,
      input alloc_way,
      input alloc_ticket,
      input copy_done,
      input copy_writeback,
      input copy_hit,
      input copy_alloc
  );
endinterface
