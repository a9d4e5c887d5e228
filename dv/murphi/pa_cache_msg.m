-- ===========================================================================
-- pa_cache_msg.m
-- Tile cache slot protocol, message level
-- ===========================================================================

-- ---------------------------------------------------------------------------
-- Sizes
-- ---------------------------------------------------------------------------

const
  NUM_SETS      : 1;
  NUM_WAYS      : 2;
  NUM_TAGS      : 3;
  QUEUE_DEPTH   : 3;
  QUAD_TILES    : 2;
  RING_SIZE     : 2;
  TICKET_MOD    : 3;
  PREFETCH_CAP  : 1;

-- ---------------------------------------------------------------------------
-- Types
-- ---------------------------------------------------------------------------

type
  set_t      : scalarset(NUM_SETS);
  way_t      : scalarset(NUM_WAYS);
  tag_t      : scalarset(NUM_TAGS);
  ticket_t   : 0..TICKET_MOD-1;
  ring_t     : 0..RING_SIZE-1;
  position_t : 1..QUEUE_DEPTH;
  count_t    : 0..QUEUE_DEPTH;
  tile_index_t : 0..QUAD_TILES-1;
  tiles_t    : 0..QUAD_TILES;
  wait_t     : 0..RING_SIZE;

  slot_state_t : enum { SLOT_INVALID, SLOT_PENDING, SLOT_VALID, SLOT_ERROR };

  slot_t : record
    state      : slot_state_t;
    tag        : tag_t;
    ticket     : ticket_t;
    pin        : count_t;
    prefetched : boolean;
    data       : tag_t;
  end;

  fill_phase_t : enum { FILL_NEED_HEADER, FILL_WAIT_HEADER, FILL_WAIT_DATA, FILL_DONE };

  fill_t : record
    phase  : fill_phase_t;
    set    : set_t;
    way    : way_t;
    tag    : tag_t;
    failed : boolean;
  end;

  read_t   : enum { READ_IDLE, READ_BUSY };
  header_t : enum { HDR_ABSENT, HDR_FETCHING, HDR_GOOD, HDR_BAD };

  ref_t : record
    set : set_t;
    tag : tag_t;
    way : way_t;
  end;

  -- wait is a checker-only count of completions the record still needs
  record_t : record
    tiles  : tiles_t;
    done   : tiles_t;
    ref    : array [tile_index_t] of ref_t;
    ticket : ticket_t;
    wait   : wait_t;
  end;

  phase_t : enum { RUNNING, DRAINING, ABORTED };
  mode_t  : enum { MODE_FULL, MODE_PROGRESS };

-- ---------------------------------------------------------------------------
-- State
-- ---------------------------------------------------------------------------

var
  mode        : mode_t;
  phase       : phase_t;
  dir         : array [set_t] of array [way_t] of slot_t;
  ring        : array [ring_t] of fill_t;
  data_read   : array [ring_t] of read_t;
  header_read : read_t;
  header      : header_t;
  ring_head   : ring_t;
  issued      : ticket_t;
  completed   : ticket_t;
  queue       : array [position_t] of record_t;
  count       : count_t;

-- ---------------------------------------------------------------------------
-- Tickets
-- ---------------------------------------------------------------------------

function distance(a : ticket_t; b : ticket_t) : ticket_t;
begin
  return (a + TICKET_MOD - b) % TICKET_MOD;
end;

function outstanding() : ticket_t;
begin
  return distance(issued, completed);
end;

-- A ticket is ready when it lies outside the in-flight window.
function ready(t : ticket_t) : boolean;
begin
  return distance(t, completed) >= outstanding();
end;

-- The ring keeps its own pointer because TICKET_MOD is not a multiple
-- of RING_SIZE.
function ring_slot(t : ticket_t) : ring_t;
begin
  return (ring_head + distance(t, completed)) % RING_SIZE;
end;

function ring_room() : boolean;
begin
  return outstanding() < RING_SIZE;
end;

-- ---------------------------------------------------------------------------
-- Directory helpers
-- ---------------------------------------------------------------------------

function holds(s : set_t; w : way_t; t : tag_t) : boolean;
begin
  return dir[s][w].state != SLOT_INVALID & dir[s][w].tag = t;
end;

function present(s : set_t; t : tag_t) : boolean;
begin
  return exists w : way_t do holds(s, w, t) end;
end;

function evictable(s : set_t; w : way_t) : boolean;
begin
  return dir[s][w].state = SLOT_INVALID
       | (dir[s][w].state != SLOT_PENDING & dir[s][w].pin = 0);
end;

function prefetched_count() : count_t;
var total : count_t;
begin
  total := 0;
  for s : set_t do
    for w : way_t do
      if dir[s][w].state != SLOT_INVALID & dir[s][w].prefetched then
        total := total + 1;
      end;
    end;
  end;
  return total;
end;

procedure clear_slot(s : set_t; w : way_t);
begin
  undefine dir[s][w];
  dir[s][w].state := SLOT_INVALID;
end;

procedure allocate(s : set_t; w : way_t; t : tag_t; pin : count_t; prefetched : boolean);
var k : ring_t;
begin
  undefine dir[s][w];
  dir[s][w].state      := SLOT_PENDING;
  dir[s][w].tag        := t;
  dir[s][w].ticket     := issued;
  dir[s][w].pin        := pin;
  dir[s][w].prefetched := prefetched;

  k := ring_slot(issued);
  if !isundefined(ring[k].phase) then
    error "fill ring entry reused before release";
  end;
  ring[k].phase := FILL_NEED_HEADER;
  ring[k].set   := s;
  ring[k].way   := w;
  ring[k].tag   := t;

  issued := (issued + 1) % TICKET_MOD;
end;

-- Record waits for the newer of its ticket and t (t is in flight).
procedure wait_for(var r : record_t; t : ticket_t);
begin
  if isundefined(r.ticket) | ready(r.ticket)
     | distance(t, completed) > distance(r.ticket, completed) then
    r.ticket := t;
  end;
  if distance(t, completed) + 1 > r.wait then
    r.wait := distance(t, completed) + 1;
  end;
end;

procedure reset_all();
begin
  for s : set_t do
    for w : way_t do
      clear_slot(s, w);
    end;
  end;
  undefine ring;
  header      := HDR_ABSENT;
  ring_head   := 0;
  issued      := 0;
  completed   := 0;
  undefine queue;
  count       := 0;
  phase       := RUNNING;
end;

-- A record that waits for no fill takes the last completed ticket.
procedure resolve_tile(var r : record_t; w : way_t);
begin
  r.ref[r.done].way := w;
  r.done := r.done + 1;
  if r.done = r.tiles & isundefined(r.ticket) then
    r.ticket := (completed + TICKET_MOD - 1) % TICKET_MOD;
  end;
end;

-- ---------------------------------------------------------------------------
-- Start states
-- ---------------------------------------------------------------------------

-- Reads in flight belong to the memory and survive a flush.
procedure start(m : mode_t);
begin
  mode := m;
  for k : ring_t do
    data_read[k] := READ_IDLE;
  end;
  header_read := READ_IDLE;
  reset_all();
end;

startstate "full"
begin
  start(MODE_FULL);
end;

-- Abort and frame start are left out so that progress cannot be reached
-- through a reset.
startstate "progress"
begin
  start(MODE_PROGRESS);
end;

-- ---------------------------------------------------------------------------
-- Demand lookup
-- ---------------------------------------------------------------------------

ruleset s0 : set_t; t0 : tag_t; two : boolean; s1 : set_t; t1 : tag_t do
  rule "quad arrives"
    phase = RUNNING
    & count < QUEUE_DEPTH
    & (count = 0 | queue[count].done = queue[count].tiles)
    & (two -> !(s0 = s1 & t0 = t1))
    & (!two -> (s0 = s1 & t0 = t1))
  ==>
  begin
    count := count + 1;
    alias r : queue[count] do
      undefine r;
      r.done       := 0;
      r.wait       := 0;
      r.ref[0].set := s0;
      r.ref[0].tag := t0;
      if two then
        r.tiles      := 2;
        r.ref[1].set := s1;
        r.ref[1].tag := t1;
      else
        r.tiles := 1;
      end;
    end;
  end;
end;

ruleset w : way_t do
  rule "demand hit"
    phase = RUNNING
    & count > 0
    & queue[count].done < queue[count].tiles
    & holds(queue[count].ref[queue[count].done].set, w,
            queue[count].ref[queue[count].done].tag)
  ==>
  begin
    alias r : queue[count] do
      alias s : dir[r.ref[r.done].set][w] do
        if s.state = SLOT_PENDING then
          wait_for(r, s.ticket);
        end;
        s.pin        := count;
        s.prefetched := false;
        resolve_tile(r, w);
      end;
    end;
  end;

  rule "demand miss"
    phase = RUNNING
    & count > 0
    & queue[count].done < queue[count].tiles
    & !present(queue[count].ref[queue[count].done].set,
               queue[count].ref[queue[count].done].tag)
    & evictable(queue[count].ref[queue[count].done].set, w)
    & ring_room()
  ==>
  begin
    alias r : queue[count] do
      wait_for(r, issued);
      allocate(r.ref[r.done].set, w, r.ref[r.done].tag, count, false);
      resolve_tile(r, w);
    end;
  end;
end;

-- ---------------------------------------------------------------------------
-- Prefetch
-- ---------------------------------------------------------------------------

ruleset s : set_t; t : tag_t; w : way_t do
  rule "prefetch miss"
    phase = RUNNING
    & !present(s, t)
    & evictable(s, w)
    & prefetched_count() < PREFETCH_CAP
    & ring_room()
  ==>
  begin
    allocate(s, w, t, 0, true);
  end;
end;

-- ---------------------------------------------------------------------------
-- Fill path
-- ---------------------------------------------------------------------------

procedure issue_data_read(k : ring_t);
begin
  if data_read[k] != READ_IDLE then
    error "data read issued twice for one ring entry";
  end;
  data_read[k]  := READ_BUSY;
  ring[k].phase := FILL_WAIT_DATA;
end;

ruleset k : ring_t do
  rule "fill reads header"
    phase = RUNNING
    & !isundefined(ring[k].phase)
    & ring[k].phase = FILL_NEED_HEADER
  ==>
  begin
    switch header
    case HDR_GOOD:
      issue_data_read(k);
    case HDR_BAD:
      ring[k].phase  := FILL_DONE;
      ring[k].failed := true;
    case HDR_ABSENT:
      if header_read != READ_IDLE then
        error "header read outstanding for an absent sector";
      end;
      header        := HDR_FETCHING;
      header_read   := READ_BUSY;
      ring[k].phase := FILL_WAIT_HEADER;
    case HDR_FETCHING:
      ring[k].phase := FILL_WAIT_HEADER;
    end;
  end;

  rule "fill gets header"
    phase = RUNNING
    & !isundefined(ring[k].phase)
    & ring[k].phase = FILL_WAIT_HEADER
    & header != HDR_FETCHING
  ==>
  begin
    switch header
    case HDR_GOOD:
      issue_data_read(k);
    case HDR_BAD:
      ring[k].phase  := FILL_DONE;
      ring[k].failed := true;
    else
      error "header sector dropped under a waiting fill";
    end;
  end;

  -- Responses arrive in any order, with or without SLVERR.
  ruleset okay : boolean do
    rule "data response"
      data_read[k] = READ_BUSY
    ==>
    begin
      if phase = RUNNING then
        if isundefined(ring[k].phase) | ring[k].phase != FILL_WAIT_DATA then
          error "data response for a ring entry that is not waiting";
        end;
        ring[k].phase  := FILL_DONE;
        ring[k].failed := !okay;
      end;
      data_read[k] := READ_IDLE;
    end;
  end;
end;

ruleset okay : boolean do
  rule "header response"
    header_read = READ_BUSY
  ==>
  begin
    if phase = RUNNING then
      if header != HDR_FETCHING then
        error "header response for a sector that is not fetching";
      end;
      header := okay ? HDR_GOOD : HDR_BAD;
    else
      header := HDR_ABSENT;
    end;
    header_read := READ_IDLE;
  end;
end;

-- A sector with a waiting fill is kept.
rule "header sector replaced"
  (header = HDR_GOOD | header = HDR_BAD)
  & forall k : ring_t do
      isundefined(ring[k].phase) | ring[k].phase != FILL_WAIT_HEADER
    end
==>
begin
  header := HDR_ABSENT;
end;

rule "fill ring releases head"
  phase = RUNNING
  & outstanding() > 0
  & !isundefined(ring[ring_head].phase)
  & ring[ring_head].phase = FILL_DONE
==>
var k : ring_t;
begin
  k := ring_head;
  alias f : ring[k] do
    alias s : dir[f.set][f.way] do
      if s.state != SLOT_PENDING | s.ticket != completed | s.tag != f.tag then
        error "fill completes into a slot that does not expect it";
      end;
      s.state := f.failed ? SLOT_ERROR : SLOT_VALID;
      s.data  := f.tag;
      undefine s.ticket;
    end;
  end;
  undefine ring[k];
  ring_head := (ring_head + 1) % RING_SIZE;
  completed := (completed + 1) % TICKET_MOD;

  for i : position_t do
    if i <= count & queue[i].wait > 0 then
      queue[i].wait := queue[i].wait - 1;
    end;
  end;
end;

-- ---------------------------------------------------------------------------
-- Sampler
-- ---------------------------------------------------------------------------

rule "sampler retires head"
  phase = RUNNING
  & count > 0
  & queue[1].done = queue[1].tiles
  & ready(queue[1].ticket)
==>
begin
  for j : tile_index_t do
    if j < queue[1].tiles then
      alias r : queue[1].ref[j] do
        alias s : dir[r.set][r.way] do
          if s.state != SLOT_VALID & s.state != SLOT_ERROR then
            error "sampled a slot that is not filled";
          end;
          if s.data != r.tag then
            error "sampled the wrong tile";
          end;
        end;
      end;
    end;
  end;

  for i : position_t do
    if i < count then
      queue[i] := queue[i + 1];
    end;
  end;
  undefine queue[count];
  count := count - 1;

  for s : set_t do
    for w : way_t do
      if dir[s][w].state != SLOT_INVALID & dir[s][w].pin > 0 then
        dir[s][w].pin := dir[s][w].pin - 1;
      end;
    end;
  end;
end;

-- ---------------------------------------------------------------------------
-- Frame start and abort
-- ---------------------------------------------------------------------------

rule "frame start"
  mode = MODE_FULL & phase = RUNNING & count = 0
==>
begin
  phase := DRAINING;
end;

-- Pins are cleared because nothing allocates before the flush.
rule "abort"
  mode = MODE_FULL & phase = RUNNING
==>
begin
  phase := ABORTED;
  undefine queue;
  count := 0;
  for s : set_t do
    for w : way_t do
      if dir[s][w].state != SLOT_INVALID then
        dir[s][w].pin := 0;
      end;
    end;
  end;
end;

rule "flush"
  phase != RUNNING
  & header_read = READ_IDLE
  & forall k : ring_t do data_read[k] = READ_IDLE end
==>
begin
  reset_all();
end;

-- ---------------------------------------------------------------------------
-- Properties
-- ---------------------------------------------------------------------------

invariant "a tile occupies one slot"
  forall s : set_t do forall a : way_t do forall b : way_t do
    a = b | dir[s][a].state = SLOT_INVALID | dir[s][b].state = SLOT_INVALID
    | dir[s][a].tag != dir[s][b].tag
  end end end;

invariant "a filled slot holds its own tile"
  forall s : set_t do forall w : way_t do
    (dir[s][w].state != SLOT_VALID & dir[s][w].state != SLOT_ERROR)
    | dir[s][w].data = dir[s][w].tag
  end end;

invariant "a queued record keeps its slots"
  forall i : position_t do forall j : tile_index_t do
    i > count | j >= queue[i].done
    | (holds(queue[i].ref[j].set, queue[i].ref[j].way, queue[i].ref[j].tag)
       & dir[queue[i].ref[j].set][queue[i].ref[j].way].pin >= i)
  end end;

invariant "pending slots own the in-flight tickets"
  phase != RUNNING
  | forall s : set_t do forall w : way_t do
      dir[s][w].state != SLOT_PENDING
      | (distance(dir[s][w].ticket, completed) < outstanding()
         & ring[ring_slot(dir[s][w].ticket)].set = s
         & ring[ring_slot(dir[s][w].ticket)].way = w)
    end end;

-- A stale ticket may look in flight after the counter wraps, which only
-- delays the record.
invariant "a ready record has all its fills"
  forall i : position_t do
    i > count | isundefined(queue[i].ticket)
    | !ready(queue[i].ticket) | queue[i].wait = 0
  end;

invariant "prefetch cap"
  prefetched_count() <= PREFETCH_CAP;

liveness "queue drains and fills complete"
  mode = MODE_FULL | (count = 0 & issued = completed);
