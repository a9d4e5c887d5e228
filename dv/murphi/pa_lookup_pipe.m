-- ===========================================================================
-- pa_lookup_pipe.m
-- Directory half lookup pipeline, cycle by cycle
-- ===========================================================================

-- ---------------------------------------------------------------------------
-- Sizes
-- ---------------------------------------------------------------------------

const
  NUM_WAYS    : 2;
  NUM_TAGS    : 3;
  QUEUE_DEPTH : 2;
  QUAD_TILES  : 2;
  RING_SIZE   : 2;
  TABLE_SIZE  : 2;

-- ---------------------------------------------------------------------------
-- Types
-- ---------------------------------------------------------------------------

type
  way_t      : 0..NUM_WAYS-1;
  tag_t      : scalarset(NUM_TAGS);
  position_t : 0..QUEUE_DEPTH;
  ticket_t   : 0..RING_SIZE;
  fill_index_t : 1..RING_SIZE;
  tile_index_t : 0..QUAD_TILES-1;
  tiles_t    : 0..QUAD_TILES;
  table_t    : 0..TABLE_SIZE-1;
  table_count_t  : 0..TABLE_SIZE;

  slot_state_t : enum { SLOT_INVALID, SLOT_PENDING, SLOT_VALID };
  kind_t       : enum { DEMAND, PREFETCH };
  outcome_t    : enum { HIT, MERGE, ALLOCATE, REPLAY, DROP };

  -- pin and seq are queue positions, ticket is a place in the fill order
  slot_t : record
    state  : slot_state_t;
    tag    : tag_t;
    ticket : ticket_t;
    pin    : position_t;
    held   : boolean;
    data   : tag_t;
  end;

  view_t : record
    state   : slot_state_t;
    tag     : tag_t;
    ticket  : ticket_t;
    guarded : boolean;
  end;

  request_t : record
    kind  : kind_t;
    tag   : tag_t;
    pos   : position_t;
  end;

  decision_t : record
    outcome : outcome_t;
    way     : way_t;
    ticket  : ticket_t;
  end;

  -- Result of the previous write stage, which the read stage missed.
  -- Tag and ticket are kept for an allocation only.
  last_t : record
    tag      : tag_t;
    way      : way_t;
    allocate : boolean;
    ticket   : ticket_t;
  end;

  -- way and ticket stay undefined while the entry waits for its lookup
  entry_t : record
    tag    : tag_t;
    ready  : boolean;
    way    : way_t;
    ticket : ticket_t;
    seq    : position_t;
  end;

  record_t : record
    tiles : tiles_t;
    tag   : array [tile_index_t] of tag_t;
    way   : array [tile_index_t] of way_t;
    wait  : ticket_t;
  end;

-- ---------------------------------------------------------------------------
-- State
-- ---------------------------------------------------------------------------

var
  dir       : array [way_t] of slot_t;
  select_req      : request_t;
  read_req        : request_t;
  write_req        : request_t;
  write_view   : array [way_t] of view_t;
  last      : last_t;
  replay    : array [0..1] of request_t;
  prefetch  : tag_t;
  table     : array [table_t] of entry_t;
  table_count   : table_count_t;
  fills     : array [fill_index_t] of way_t;
  fill_count    : ticket_t;
  queue     : array [1..QUEUE_DEPTH] of record_t;
  count     : position_t;
  front     : tiles_t;

-- ---------------------------------------------------------------------------
-- Helpers
-- ---------------------------------------------------------------------------

function busy(r : request_t) : boolean;
begin
  return !isundefined(r.kind);
end;

function front_busy() : boolean;
begin
  return count > 0 & front < queue[count].tiles;
end;

function issued(i : position_t; j : tile_index_t) : boolean;
begin
  return j < queue[i].tiles & (i < count | j < front);
end;

function resolved(i : position_t) : boolean;
begin
  return !(i = count & front_busy())
       & forall j : tile_index_t do j >= queue[i].tiles | !isundefined(queue[i].way[j]) end;
end;

function table_find(t : tag_t) : table_count_t;
begin
  for i : table_t do
    if i < table_count & table[i].tag = t then
      return i;
    end;
  end;
  return TABLE_SIZE;
end;

function first_ready() : table_count_t;
begin
  for i : table_t do
    if i < table_count & table[i].ready then
      return i;
    end;
  end;
  return TABLE_SIZE;
end;

function max_ticket(a : ticket_t; b : ticket_t) : ticket_t;
begin
  return a > b ? a : b;
end;

function max_position(a : position_t; b : position_t) : position_t;
begin
  return a > b ? a : b;
end;

function quad_uses(pos : position_t; t : tag_t) : boolean;
begin
  return exists j : tile_index_t do j < queue[pos].tiles & queue[pos].tag[j] = t end;
end;

-- Geometry bound: the quads from the oldest unresolved one onward use at
-- most NUM_WAYS tiles of the set.
function window_fits(t0 : tag_t; two : boolean; t1 : tag_t) : boolean;
var used  : array [tag_t] of boolean;
    first : position_t;
    tiles : 0..NUM_TAGS;
begin
  for t : tag_t do
    used[t] := false;
  end;
  used[t0] := true;
  if two then
    used[t1] := true;
  end;
  first := count + 1;
  for i : 1..QUEUE_DEPTH do
    if i <= count & first > count & !resolved(i) then
      first := i;
    end;
  end;
  for i : 1..QUEUE_DEPTH do
    if i >= first & i <= count then
      for j : tile_index_t do
        if j < queue[i].tiles then
          used[queue[i].tag[j]] := true;
        end;
      end;
    end;
  end;
  tiles := 0;
  for t : tag_t do
    if used[t] then
      tiles := tiles + 1;
    end;
  end;
  return tiles <= NUM_WAYS;
end;

-- ---------------------------------------------------------------------------
-- Write stage decision
-- ---------------------------------------------------------------------------

function last_valid() : boolean;
begin
  return !isundefined(last.way);
end;

function last_allocates() : boolean;
begin
  return last_valid() & last.allocate;
end;

function write_merges() : boolean;
begin
  return busy(write_req) & last_allocates() & last.tag = write_req.tag;
end;

function view_hit() : boolean;
begin
  return exists w : way_t do
    write_view[w].state != SLOT_INVALID & write_view[w].tag = write_req.tag
  end;
end;

-- The way that the previous write stage hit is never a victim.
function victim_ok(w : way_t) : boolean;
begin
  return (write_view[w].state = SLOT_INVALID
          | (write_view[w].state = SLOT_VALID & !write_view[w].guarded))
       & !(last_valid() & last.way = w);
end;

function write_can_allocate() : boolean;
begin
  return busy(write_req) & !last_allocates() & !view_hit()
       & fill_count < RING_SIZE
       & exists w : way_t do victim_ok(w) end;
end;

-- A request behind an allocation in its set is held in the read stage
-- unless it asks for the same tile, so it never decides on a stale set.
function decide(victim : way_t) : decision_t;
var d : decision_t;
begin
  undefine d;
  if write_merges() then
    d.outcome := MERGE;
    d.way     := last.way;
    d.ticket  := last.ticket;
  elsif last_allocates() then
    error "write stage decides on a set read before the previous allocation";
  elsif view_hit() then
    d.outcome := HIT;
    for w : way_t do
      if write_view[w].state != SLOT_INVALID & write_view[w].tag = write_req.tag then
        d.way    := w;
        d.ticket := write_view[w].state = SLOT_PENDING ? write_view[w].ticket : 0;
      end;
    end;
  elsif write_can_allocate() then
    d.outcome := ALLOCATE;
    d.way     := victim;
    d.ticket  := 0;
  elsif write_req.kind = DEMAND then
    d.outcome := REPLAY;
  else
    d.outcome := DROP;
  end;
  return d;
end;

-- ---------------------------------------------------------------------------
-- Table write-back
-- ---------------------------------------------------------------------------

procedure write_back(i : table_t);
begin
  alias e : table[i] do
    alias s : dir[e.way] do
      if s.state = SLOT_INVALID | s.tag != e.tag | !s.held then
        error "table entry writes back to a slot it does not hold";
      end;
      if e.seq < s.pin then
        error "pin write lowers a pin";
      end;
      s.pin  := e.seq;
      s.held := false;
    end;
  end;
  for k : table_t do
    if k >= i & k + 1 < table_count then
      table[k] := table[k + 1];
    end;
  end;
  table_count := table_count - 1;
  undefine table[table_count];
end;

-- ---------------------------------------------------------------------------
-- Directory write stage
-- ---------------------------------------------------------------------------

procedure write_stage(d : decision_t);
var i : table_count_t;
    t : ticket_t;
begin
  alias r : write_req do
    t := d.ticket;

    if d.outcome = ALLOCATE then
      if dir[d.way].state = SLOT_PENDING
         | (dir[d.way].state = SLOT_VALID & (dir[d.way].held | dir[d.way].pin > 0)) then
        error "victim is pending, pinned or held";
      end;
      fill_count := fill_count + 1;
      fills[fill_count] := d.way;
      t := fill_count;
      undefine dir[d.way];
      dir[d.way].state  := SLOT_PENDING;
      dir[d.way].tag    := r.tag;
      dir[d.way].ticket := t;
      dir[d.way].pin    := 0;
      dir[d.way].held   := false;
    end;

    if r.kind = DEMAND then
      alias s : dir[d.way] do
        if s.state = SLOT_INVALID | s.tag != r.tag then
          error "demand lookup resolves to a slot without its tile";
        end;
        if r.pos < s.pin then
          error "pin write lowers a pin";
        end;
        s.pin  := r.pos;
        s.held := true;
      end;

      i := table_find(r.tag);
      if i = TABLE_SIZE | table[i].ready then
        error "directory answer without a waiting table entry";
      end;
      table[i].ready  := true;
      table[i].way    := d.way;
      table[i].ticket := t;

      -- Every reference waiting on the entry takes the slot
      for q : 1..QUEUE_DEPTH do
        for j : tile_index_t do
          if q <= count & issued(q, j) & queue[q].tag[j] = r.tag
             & isundefined(queue[q].way[j]) then
            queue[q].way[j] := d.way;
            queue[q].wait   := max_ticket(queue[q].wait, t);
          end;
        end;
      end;
    end;

    last.way      := d.way;
    last.allocate := d.outcome = ALLOCATE;
    if d.outcome = ALLOCATE then
      last.tag    := r.tag;
      last.ticket := t;
    end;
  end;
end;

-- ---------------------------------------------------------------------------
-- Start state
-- ---------------------------------------------------------------------------

procedure clear_all();
begin
  undefine dir;
  for w : way_t do
    dir[w].state := SLOT_INVALID;
  end;
  undefine select_req;
  undefine read_req;
  undefine write_req;
  undefine write_view;
  undefine last;
  undefine replay;
  undefine prefetch;
  undefine table;
  table_count := 0;
  undefine fills;
  fill_count  := 0;
  undefine queue;
  count       := 0;
  front       := 0;
end;

startstate "reset"
begin
  clear_all();
end;

-- ---------------------------------------------------------------------------
-- Inputs
-- ---------------------------------------------------------------------------

ruleset t0 : tag_t; two : boolean; t1 : tag_t do
  rule "quad arrives"
    count < QUEUE_DEPTH
    & !front_busy()
    & (two -> t0 != t1)
    & (!two -> t0 = t1)
    & window_fits(t0, two, t1)
  ==>
  begin
    count := count + 1;
    alias q : queue[count] do
      undefine q;
      q.wait   := 0;
      q.tag[0] := t0;
      if two then
        q.tiles  := 2;
        q.tag[1] := t1;
      else
        q.tiles := 1;
      end;
    end;
    front := 0;
  end;
end;

ruleset t : tag_t do
  rule "prefetch arrives"
    isundefined(prefetch)
  ==>
  begin
    prefetch := t;
  end;
end;

-- ---------------------------------------------------------------------------
-- Clock
-- ---------------------------------------------------------------------------

ruleset victim : way_t do
  rule "clock"
    (busy(select_req) | busy(read_req) | busy(write_req) | busy(replay[0]) | front_busy()
     | !isundefined(prefetch))
    & (write_can_allocate() -> victim_ok(victim))
    & (!write_can_allocate() -> victim = 0)
  ==>
  var d         : decision_t;
      view      : array [way_t] of view_t;
      next_select : request_t;
      i         : table_count_t;
      replays   : boolean;
      stalled   : boolean;
      hold      : boolean;
  begin
    -- Read stage
    undefine view;
    if busy(read_req) then
      for w : way_t do
        view[w].state := dir[w].state;
        if dir[w].state != SLOT_INVALID then
          view[w].tag     := dir[w].tag;
          view[w].guarded := dir[w].pin > 0 | dir[w].held;
          if dir[w].state = SLOT_PENDING then
            view[w].ticket := dir[w].ticket;
          end;
        end;
      end;
    end;

    -- Write stage decision
    undefine d;
    replays := false;
    stalled := false;
    hold    := false;
    if busy(write_req) then
      d := decide(victim);
      replays := d.outcome = REPLAY;
      stalled := replays & write_req.kind = DEMAND;
      hold    := d.outcome = ALLOCATE & busy(read_req) & read_req.tag != write_req.tag;
    end;

    -- Issue and replay. A replay drops the requests in the select and read
    -- stages, and they are selected again after the replayed one.
    undefine next_select;
    if replays then
      next_select := write_req;
      if busy(replay[0]) then
        error "replay buffer overrun";
      end;
      if busy(read_req) then
        replay[0] := read_req;
        replay[1] := select_req;
      else
        replay[0] := select_req;
      end;
    elsif hold then
      next_select := select_req;
    elsif busy(replay[0]) then
      next_select := replay[0];
      replay[0] := replay[1];
      undefine replay[1];
    elsif front_busy() then
      alias q : queue[count] do
        i := table_find(q.tag[front]);
        if i < TABLE_SIZE then
          if table[i].ready then
            q.way[front] := table[i].way;
            q.wait       := max_ticket(q.wait, table[i].ticket);
          end;
          table[i].seq := max_position(table[i].seq, count);
          front := front + 1;
        elsif table_count < TABLE_SIZE | first_ready() < TABLE_SIZE then
          if table_count = TABLE_SIZE then
            write_back(first_ready());
          end;
          undefine table[table_count];
          table[table_count].tag   := q.tag[front];
          table[table_count].ready := false;
          table[table_count].seq   := count;
          table_count := table_count + 1;

          next_select.kind := DEMAND;
          next_select.tag  := q.tag[front];
          next_select.pos  := count;
          front := front + 1;
        end;
      end;
    end;
    if !hold & !busy(next_select) & !isundefined(prefetch) then
      next_select.kind := PREFETCH;
      next_select.tag  := prefetch;
      undefine prefetch;
    end;

    -- Write stage update
    undefine last;
    if busy(write_req) & !replays & d.outcome != DROP then
      write_stage(d);
    end;

    -- Stalled demand releases table entries its quad does not use
    if stalled then
      i := TABLE_SIZE;
      for k : table_t do
        if i = TABLE_SIZE & k < table_count & table[k].ready
           & !quad_uses(write_req.pos, table[k].tag) then
          i := k;
        end;
      end;
      if i < TABLE_SIZE then
        write_back(i);
      end;
    end;

    -- Advance. A held request reads the set again with the write of this
    -- clock, as the RTL's copy takes it.
    if busy(read_req) & !replays & !hold then
      write_req  := read_req;
      write_view := view;
    else
      undefine write_req;
      undefine write_view;
    end;
    if replays then
      undefine read_req;
    elsif !hold then
      read_req := select_req;
    end;
    select_req := next_select;
  end;
end;

-- ---------------------------------------------------------------------------
-- Sampler and fill completion
-- ---------------------------------------------------------------------------

procedure drop_position(var p : position_t);
begin
  if p > 0 then
    p := p - 1;
  end;
end;

rule "sampler retires head"
  count > 0 & resolved(1) & queue[1].wait = 0
==>
begin
  for j : tile_index_t do
    if j < queue[1].tiles then
      alias s : dir[queue[1].way[j]] do
        if s.state != SLOT_VALID then
          error "sampled a slot that is not filled";
        end;
        if s.data != queue[1].tag[j] then
          error "sampled the wrong tile";
        end;
      end;
    end;
  end;

  for i : 1..QUEUE_DEPTH do
    if i < count then
      queue[i] := queue[i + 1];
    end;
  end;
  undefine queue[count];
  count := count - 1;

  for w : way_t do
    if dir[w].state != SLOT_INVALID then
      drop_position(dir[w].pin);
    end;
  end;
  for k : table_t do
    if k < table_count then
      drop_position(table[k].seq);
    end;
  end;
  if busy(select_req) & select_req.kind = DEMAND then drop_position(select_req.pos); end;
  if busy(read_req) & read_req.kind = DEMAND then drop_position(read_req.pos); end;
  if busy(write_req) & write_req.kind = DEMAND then drop_position(write_req.pos); end;
  for k : 0..1 do
    if busy(replay[k]) & replay[k].kind = DEMAND then drop_position(replay[k].pos); end;
  end;
end;

procedure drop_ticket(var t : ticket_t);
begin
  if t > 0 then
    t := t - 1;
  end;
end;

rule "fill completes"
  fill_count > 0
==>
begin
  alias s : dir[fills[1]] do
    if s.state != SLOT_PENDING | s.ticket != 1 then
      error "fill completes out of ticket order";
    end;
    s.state := SLOT_VALID;
    s.data  := s.tag;
    undefine s.ticket;
  end;
  for k : fill_index_t do
    if k < fill_count then
      fills[k] := fills[k + 1];
    end;
  end;
  undefine fills[fill_count];
  fill_count := fill_count - 1;

  for w : way_t do
    if dir[w].state = SLOT_PENDING then
      dir[w].ticket := dir[w].ticket - 1;
    end;
    if busy(write_req) & write_view[w].state = SLOT_PENDING then
      drop_ticket(write_view[w].ticket);
    end;
  end;
  if last_allocates() then
    drop_ticket(last.ticket);
  end;
  for k : table_t do
    if k < table_count & table[k].ready then
      drop_ticket(table[k].ticket);
    end;
  end;
  for i : 1..QUEUE_DEPTH do
    if i <= count then
      drop_ticket(queue[i].wait);
    end;
  end;
end;

-- The table is dropped without write-back because the directory is cleared.
rule "frame flush"
  !busy(select_req) & !busy(read_req) & !busy(write_req) & !busy(replay[0])
  & isundefined(prefetch)
  & count = 0 & fill_count = 0
  & (table_count > 0 | exists w : way_t do dir[w].state != SLOT_INVALID end)
==>
begin
  clear_all();
end;

-- ---------------------------------------------------------------------------
-- Properties
-- ---------------------------------------------------------------------------

invariant "a tile occupies one slot"
  forall a : way_t do forall b : way_t do
    a = b | dir[a].state = SLOT_INVALID | dir[b].state = SLOT_INVALID
    | dir[a].tag != dir[b].tag
  end end;

invariant "a queued record keeps its slots"
  forall i : 1..QUEUE_DEPTH do forall j : tile_index_t do
    i > count | j >= queue[i].tiles | isundefined(queue[i].way[j])
    | (dir[queue[i].way[j]].state != SLOT_INVALID
       & dir[queue[i].way[j]].tag = queue[i].tag[j])
  end end;

invariant "a referenced slot is pinned or held"
  forall i : 1..QUEUE_DEPTH do forall j : tile_index_t do
    i > count | j >= queue[i].tiles | isundefined(queue[i].way[j])
    | dir[queue[i].way[j]].state = SLOT_INVALID
    | dir[queue[i].way[j]].pin >= i
    | exists k : table_t do
        k < table_count & table[k].ready & table[k].way = queue[i].way[j] & table[k].seq >= i
      end
  end end;

invariant "held slots are exactly the ready table entries"
  forall w : way_t do
    (dir[w].state != SLOT_INVALID & dir[w].held)
    = exists k : table_t do k < table_count & table[k].ready & table[k].way = w end
  end;

invariant "table entries hold their tiles"
  forall k : table_t do
    k >= table_count | !table[k].ready
    | (dir[table[k].way].state != SLOT_INVALID & dir[table[k].way].tag = table[k].tag)
  end;

invariant "pending slots are in fill order"
  forall w : way_t do
    dir[w].state != SLOT_PENDING
    | (dir[w].ticket >= 1 & dir[w].ticket <= fill_count & fills[dir[w].ticket] = w)
  end;

liveness "queue drains and fills complete"
  count = 0 & fill_count = 0 & !busy(select_req) & !busy(read_req) & !busy(write_req)
  & !busy(replay[0]);
