-- Stagger ring of inu_stg against an AXI memory, message level.

const
  SLOTS: 2;                     -- ring slots
  BURSTS: 2;                    -- bursts a line
  LINES: 2;                     -- HEIGHT
  ENTRIES: 2;                   -- long-frame queue entries
  SFQ_DEPTH: 1;                 -- short-frame queue entries
  RD_FIFO: 2;                   -- read FIFO, in bursts
  WR_DEPTH: 2;                  -- ring writes in flight

type
  slot_t: 0..SLOTS-1;
  used_t: 0..SLOTS;
  burst_t: 0..BURSTS-1;
  bcount_t: 0..BURSTS;
  line_t: 0..LINES-1;
  lcount_t: 0..LINES;
  entry_t: 0..ENTRIES-1;
  sfq_t: 0..SFQ_DEPTH-1;
  sfq_count_t: 0..SFQ_DEPTH;
  rfifo_t: 0..RD_FIFO;
  wq_t: 0..WR_DEPTH-1;
  wq_count_t: 0..WR_DEPTH;
  rq_t: 0..RD_FIFO-1;

  slot_state_e: enum {S_FREE, S_WRITE, S_DONE, S_READ, S_FREED};

  slot_r: record
    state: slot_state_e;
    wr_issued: bcount_t;
    wr_resp: bcount_t;
    bad: boolean;
    rd_issued: bcount_t;
    rel: boolean;               -- released while its reads are in flight
  end;

  entry_r: record
    live: boolean;
    first: slot_t;
    lines: lcount_t;
    closed: boolean;
    paired: boolean;
  end;

  sfq_r: record
    paired: boolean;
    ent: entry_t;
  end;

  wreq_r: record
    slot: slot_t;
    burst: burst_t;
    old: boolean;               -- its slot has been taken by a newer line
  end;

  rreq_r: record
    slot: slot_t;
    burst: burst_t;
    old: boolean;               -- its slot has been taken by a newer line
    dropped: boolean;           -- its frame has ended at the join
    done: boolean;
    val: boolean;
  end;

var
  -- ring
  slot: array [slot_t] of slot_r;
  wr_out: array [slot_t] of wq_count_t;   -- writes in flight, any generation
  rd_out: array [slot_t] of rfifo_t;      -- reads in flight, any generation
  alloc_ptr: slot_t;
  used: used_t;

  -- long-frame queue and writer
  ent: array [entry_t] of entry_r;
  latest: entry_t;
  latest_valid: boolean;
  open: boolean;                          -- line of the latest frame being written

  -- short-frame queue, index 0 is the head
  sfq: array [sfq_t] of sfq_r;
  sfq_count: sfq_count_t;

  -- ring reader
  dec: lcount_t;                          -- lines of the head frame decided
  absent: array [line_t] of boolean;
  rd_active: boolean;

  -- join
  join_line: lcount_t;
  join_burst: bcount_t;
  fifo: rfifo_t;                          -- bursts of the head frame ready
  res: rfifo_t;                           -- read FIFO space reserved

  -- memory, ID 0, true where a burst holds the data of its slot's line
  mem: array [slot_t] of array [burst_t] of boolean;
  wq: array [wq_t] of wreq_r;
  wq_count: wq_count_t;
  wq_perf: wq_count_t;                    -- writes at the front already performed
  rq: array [rq_t] of rreq_r;
  rq_count: 0..RD_FIFO;

-- HELPERS

function ring(base: slot_t; offset: 0..SLOTS+LINES): slot_t;
begin
  return (base + offset) % SLOTS;
end;

function free_ptr(): slot_t;
begin
  return (alloc_ptr + SLOTS - used) % SLOTS;
end;

function in_use(s: slot_t): boolean;
begin
  return (s + SLOTS - free_ptr()) % SLOTS < used;
end;

procedure clear_slot(s: slot_t);
begin
  slot[s].state := S_FREE;
  undefine slot[s].wr_issued;
  undefine slot[s].wr_resp;
  undefine slot[s].bad;
  undefine slot[s].rd_issued;
  undefine slot[s].rel;
end;

-- A line closes when it ends, aborts or is cut. It is bad unless complete.
procedure close_open();
var s: slot_t;
begin
  if open then
    s := ring(ent[latest].first, ent[latest].lines - 1);
    if slot[s].wr_issued < BURSTS then
      slot[s].bad := true;
    end;
    slot[s].state := S_DONE;
    open := false;
  end;
end;

-- Lines from 'from' on of entry e are handed back without a read.
procedure release_lines(e: entry_t; from: lcount_t);
var s: slot_t;
begin
  for l: line_t do
    if l >= from & l < ent[e].lines then
      s := ring(ent[e].first, l);
      assert slot[s].state = S_DONE "released line not closed";
      slot[s].state := S_FREED;
    end;
  end;
end;

procedure end_latest(e: entry_t);
begin
  if latest_valid & latest = e then
    close_open();
    latest_valid := false;
  end;
  ent[e].closed := true;
end;

procedure free_entry(e: entry_t);
begin
  ent[e].live := false;
  undefine ent[e].first;
  undefine ent[e].lines;
  undefine ent[e].closed;
  undefine ent[e].paired;
end;

procedure release_unpaired(e: entry_t);
begin
  end_latest(e);
  release_lines(e, 0);
  free_entry(e);
end;

procedure sfq_push(p: boolean; e: entry_t);
begin
  sfq[sfq_count].paired := p;
  if p then
    sfq[sfq_count].ent := e;
  end;
  sfq_count := sfq_count + 1;
end;

procedure sfq_pop();
begin
  for i: sfq_t do
    if i + 1 < sfq_count then
      sfq[i] := sfq[i + 1];
    end;
  end;
  sfq_count := sfq_count - 1;
  undefine sfq[sfq_count];
end;

-- A read slot is free once nothing more will be issued and every read is back.
procedure try_free_read(s: slot_t);
begin
  if slot[s].state = S_READ & rd_out[s] = 0 &
     (slot[s].rd_issued = BURSTS | slot[s].rel) then
    slot[s].state := S_FREED;
  end;
end;

function head_ent(): entry_t;
begin
  return sfq[0].ent;
end;

function reading_slot(): slot_t;
begin
  return ring(ent[head_ent()].first, dec - 1);
end;

-- START

startstate "reset"
begin
  for s: slot_t do
    clear_slot(s);
    wr_out[s] := 0;
    rd_out[s] := 0;
    for b: burst_t do
      mem[s][b] := false;
    end;
  end;
  alloc_ptr := 0;
  used := 0;
  for e: entry_t do
    ent[e].live := false;
  end;
  undefine latest;
  latest_valid := false;
  open := false;
  undefine sfq;
  sfq_count := 0;
  dec := 0;
  undefine absent;
  rd_active := false;
  join_line := 0;
  join_burst := 0;
  fifo := 0;
  res := 0;
  undefine wq;
  wq_count := 0;
  wq_perf := 0;
  undefine rq;
  rq_count := 0;
end;

-- LONG INPUT AND RING WRITER

-- The lowest free entry takes the frame. A frame that finds none is dropped,
-- which the model shows as a start that waits.
ruleset e: entry_t do
  rule "long start of frame"
    !ent[e].live & forall i: entry_t do i < e -> ent[i].live end
  ==>
  begin
    if latest_valid then
      if ent[latest].paired then
        end_latest(latest);
      else
        release_unpaired(latest);
      end;
    end;
    ent[e].live := true;
    ent[e].first := alloc_ptr;
    ent[e].lines := 0;
    ent[e].closed := false;
    ent[e].paired := false;
    latest := e;
    latest_valid := true;
  end;
endruleset;

rule "long line start"
  latest_valid & !ent[latest].closed & !open & ent[latest].lines < LINES
==>
var s: slot_t;
begin
  if used < SLOTS then
    s := alloc_ptr;
    assert slot[s].state = S_FREE "allocated slot in use";
    slot[s].state := S_WRITE;
    slot[s].wr_issued := 0;
    slot[s].wr_resp := 0;
    slot[s].bad := false;
    slot[s].rd_issued := 0;
    slot[s].rel := false;
    for b: burst_t do
      mem[s][b] := false;
    end;
    for i: wq_t do
      if i < wq_count then
        if wq[i].slot = s then
          wq[i].old := true;
        end;
      end;
    end;
    for i: rq_t do
      if i < rq_count then
        if rq[i].slot = s then
          rq[i].old := true;
        end;
      end;
    end;
    alloc_ptr := (alloc_ptr + 1) % SLOTS;
    used := used + 1;
    ent[latest].lines := ent[latest].lines + 1;
    open := true;
  else
    -- first beat dropped for want of a slot, so the rest of the frame goes
    ent[latest].closed := true;
  end;
end;

rule "ring write burst"
  open & wq_count < WR_DEPTH &
  slot[ring(ent[latest].first, ent[latest].lines - 1)].wr_issued < BURSTS
==>
var s: slot_t;
begin
  s := ring(ent[latest].first, ent[latest].lines - 1);
  assert rd_out[s] = 0 "ring write to a slot with a read in flight";
  wq[wq_count].slot := s;
  wq[wq_count].burst := slot[s].wr_issued;
  wq[wq_count].old := false;
  wq_count := wq_count + 1;
  wr_out[s] := wr_out[s] + 1;
  slot[s].wr_issued := slot[s].wr_issued + 1;
end;

rule "long line end"
  open & slot[ring(ent[latest].first, ent[latest].lines - 1)].wr_issued = BURSTS
==>
begin
  close_open();
  if ent[latest].lines = LINES then
    ent[latest].closed := true;
  end;
end;

rule "long line abort"
  open & slot[ring(ent[latest].first, ent[latest].lines - 1)].wr_issued < BURSTS
==>
begin
  close_open();
  if ent[latest].lines = LINES then
    ent[latest].closed := true;
  end;
end;

-- PAIRING

rule "short start of frame, paired"
  latest_valid & !ent[latest].paired & sfq_count < SFQ_DEPTH
==>
begin
  ent[latest].paired := true;
  sfq_push(true, latest);
end;

rule "long frame released unpaired"
  latest_valid & !ent[latest].paired
==>
begin
  release_unpaired(latest);
end;

-- RING READER

rule "reader decides a line"
  sfq_count > 0 & sfq[0].paired & !rd_active & dec < LINES
==>
var e: entry_t;
var s: slot_t;
begin
  e := head_ent();
  if dec < ent[e].lines then
    s := ring(ent[e].first, dec);
    if slot[s].state = S_DONE &
       slot[s].wr_resp = slot[s].wr_issued then
      if slot[s].bad then
        slot[s].state := S_FREED;
        absent[dec] := true;
      else
        assert slot[s].state = S_DONE "ring line read twice";
        slot[s].state := S_READ;
        absent[dec] := false;
        rd_active := true;
      end;
      dec := dec + 1;
    end;
  elsif ent[e].closed then
    absent[dec] := true;
    dec := dec + 1;
  end;
end;

rule "ring read burst"
  rd_active & res < RD_FIFO
==>
var s: slot_t;
begin
  s := reading_slot();
  assert wr_out[s] = 0 "ring read ahead of a write response";
  rq[rq_count].slot := s;
  rq[rq_count].burst := slot[s].rd_issued;
  rq[rq_count].old := false;
  rq[rq_count].dropped := false;
  rq[rq_count].done := false;
  undefine rq[rq_count].val;
  rq_count := rq_count + 1;
  rd_out[s] := rd_out[s] + 1;
  res := res + 1;
  slot[s].rd_issued := slot[s].rd_issued + 1;
  if slot[s].rd_issued = BURSTS then
    rd_active := false;
  end;
end;

-- MEMORY
-- Writes of one ID are performed and answered in order. Reads of one ID are
-- answered in order but performed at any time after their request, and
-- nothing orders a read against a write.

rule "memory performs ring write"
  wq_perf < wq_count
==>
begin
  mem[wq[wq_perf].slot][wq[wq_perf].burst] := !wq[wq_perf].old;
  wq_perf := wq_perf + 1;
end;

ruleset err: boolean do
  rule "ring write response"
    wq_perf > 0
  ==>
  var w: wreq_r;
  begin
    w := wq[0];
    for i: wq_t do
      if i + 1 < wq_count then
        wq[i] := wq[i + 1];
      end;
    end;
    wq_count := wq_count - 1;
    wq_perf := wq_perf - 1;
    undefine wq[wq_count];

    assert wr_out[w.slot] > 0 "write response not expected";
    wr_out[w.slot] := wr_out[w.slot] - 1;
    if !w.old then
      if slot[w.slot].state = S_WRITE | slot[w.slot].state = S_DONE then
        slot[w.slot].wr_resp := slot[w.slot].wr_resp + 1;
        if err then
          slot[w.slot].bad := true;
        end;
      else
        -- a line that was skipped, read or freed needed every response first
        assert slot[w.slot].state = S_FREED | slot[w.slot].state = S_FREE
          "write response for a line in use";
      end;
    end;
  end;
endruleset;

ruleset i: rq_t do
  rule "memory performs ring read"
    i < rq_count & !rq[i].done
  ==>
  begin
    rq[i].val := mem[rq[i].slot][rq[i].burst];
    rq[i].done := true;
  end;
endruleset;

rule "ring read data"
  rq_count > 0 & rq[0].done
==>
var r: rreq_r;
begin
  r := rq[0];
  for i: rq_t do
    if i + 1 < rq_count then
      rq[i] := rq[i + 1];
    end;
  end;
  rq_count := rq_count - 1;
  undefine rq[rq_count];

  assert rd_out[r.slot] > 0 "read data not expected";
  rd_out[r.slot] := rd_out[r.slot] - 1;
  if !r.dropped then
    assert !r.old & slot[r.slot].state = S_READ
      "read data for a slot that changed owner";
    assert r.val "read data older or newer than the line";
    fifo := fifo + 1;
  else
    -- data of an ended frame are dropped on arrival
    res := res - 1;
  end;
  if !r.old then
    try_free_read(r.slot);
  end;
end;

-- FREE POINTER

rule "free pointer advances"
  used > 0 & slot[free_ptr()].state = S_FREED
==>
begin
  clear_slot(free_ptr());
  used := used - 1;
end;

-- JOIN

rule "join takes a long burst"
  sfq_count > 0 & sfq[0].paired & join_line < dec & join_line < LINES &
  !absent[join_line] & fifo > 0
==>
begin
  fifo := fifo - 1;
  res := res - 1;
  join_burst := join_burst + 1;
  if join_burst = BURSTS then
    join_burst := 0;
    join_line := join_line + 1;
  end;
end;

rule "join line with the long exposure absent"
  sfq_count > 0 & join_line < LINES & join_burst = 0 &
  (!sfq[0].paired | (join_line < dec & absent[join_line]))
==>
begin
  join_line := join_line + 1;
end;

-- A frame ends after HEIGHT lines, or earlier when the next short start of
-- frame cuts it.
rule "join end of frame"
  sfq_count > 0 & join_line > 0 & join_burst = 0
==>
var e: entry_t;
var s: slot_t;
begin
  if sfq[0].paired then
    e := head_ent();
    end_latest(e);
    if rd_active then
      s := reading_slot();
      rd_active := false;
      slot[s].rel := true;
      try_free_read(s);
    end;
    release_lines(e, dec);
    free_entry(e);
    res := res - fifo;
    fifo := 0;
    for i: rq_t do
      if i < rq_count then
        rq[i].dropped := true;
      end;
    end;
  end;
  dec := 0;
  undefine absent;
  join_line := 0;
  join_burst := 0;
  sfq_pop();
end;

-- CHECKS

invariant "free slots lie outside the used range"
  forall s: slot_t do (slot[s].state = S_FREE) = !in_use(s) end;

invariant "reservation covers reads in flight and ready data"
  fifo <= res & rq_count <= res;

invariant "unread lines keep their slots"
  forall e: entry_t do
    ent[e].live -> forall l: line_t do
      (l < ent[e].lines &
       !(sfq_count > 0 & sfq[0].paired & sfq[0].ent = e & l < dec)) ->
        (in_use(ring(ent[e].first, l)) &
         (slot[ring(ent[e].first, l)].state = S_WRITE |
          slot[ring(ent[e].first, l)].state = S_DONE))
    end
  end;

liveness "every frame finishes and every slot comes back"
  sfq_count = 0 & !latest_valid & used = 0 & wq_count = 0 & rq_count = 0 &
  forall e: entry_t do !ent[e].live end;
