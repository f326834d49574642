-- Ring reader pipeline of inu_stg against an AXI memory, cycle by cycle.

const
  SLOTS: 2;                     -- ring slots
  SEQN: 4;                      -- slot sequence, index and wrap bit
  HEIGHT: 2;                    -- lines a frame
  BURSTS: 2;                    -- bursts a line
  CTXN: 2;                      -- frame contexts, one long-frame entry each
  SFQN: 2;                      -- short-frame queue
  FIFO: 2;                      -- read FIFO, in bursts
  TAGN: 4;                      -- read tags
  DESCN: 2;                     -- line descriptors
  WR: 2;                        -- ring write bursts held by the writer
  WQN: 3;                       -- WR and the last burst of a killed line

type
  seq_t: 0..SEQN-1;
  slot_t: 0..SLOTS-1;
  ctx_t: 0..CTXN-1;
  lines_t: 0..HEIGHT;
  row_t: 0..HEIGHT-1;
  bcount_t: 0..BURSTS;
  inflight_t: 0..FIFO;
  ready_t: -FIFO..FIFO;
  fidx_t: 0..FIFO-1;
  tidx_t: 0..TAGN-1;
  tcount_t: 0..TAGN;
  didx_t: 0..DESCN-1;
  dcount_t: 0..DESCN;
  sidx_t: 0..SFQN-1;
  scount_t: 0..SFQN;
  widx_t: 0..WQN-1;
  wcount_t: 0..WQN;

  rd_state_e: enum {RD_IDLE, RD_SIZE, RD_BURSTS, RD_DECIDE, RD_ISSUE, RD_DONE};

  entry_r: record
    first: seq_t;
    lines: lines_t;
    closed: boolean;
    released: boolean;
    paired: boolean;
  end;

  sfq_r: record
    ctx: ctx_t;
    paired: boolean;
  end;

  tag_r: record
    seq: seq_t;
    last: boolean;
  end;

  wq_r: record
    seq: seq_t;
    last: boolean;
  end;

var
  -- long-frame queue
  lng: array [ctx_t] of entry_r;
  latest: ctx_t;
  latest_valid: boolean;

  -- short-frame queue, entry 0 is the head
  sfq: array [sidx_t] of sfq_r;
  sfq_count: scount_t;

  -- slot table
  bad: array [slot_t] of boolean;
  freeable: array [slot_t] of boolean;
  first: array [slot_t] of boolean;          -- first line of its frame
  cut: array [slot_t] of boolean;            -- released from here to the frame end
  tail: boolean;                             -- free pointer inside a released frame
  alloc_q: seq_t;
  free_q: seq_t;

  -- ring writer
  line_open: boolean;
  open_seq: seq_t;
  open_bursts: bcount_t;
  wq: array [widx_t] of wq_r;                -- bursts in the buffer or in flight
  wq_count: wcount_t;
  done_q: seq_t;

  -- ring reader
  ahead: boolean;                            -- reader on the frame after the join's
  lead: inflight_t;                          -- bursts reserved for that frame
  desc_lead: dcount_t;                       -- descriptors of that frame
  st: rd_state_e;
  line_q: lines_t;
  burst_q: bcount_t;
  seq_q: seq_t;
  req_valid: boolean;
  tags: array [tidx_t] of tag_r;             -- entry 0 is the oldest
  tag_count: tcount_t;
  inflight: inflight_t;                      -- res - fill
  ready: ready_t;                            -- fill - rd
  desc: array [didx_t] of boolean;           -- absent flags, entry 0 first
  desc_count: dcount_t;

  -- join
  j_frame: boolean;
  j_paired: boolean;
  j_row: row_t;
  j_known: boolean;
  j_absent: boolean;
  j_col: bcount_t;
  j_held: boolean;

  -- checker state
  drain: boolean;                            -- inputs follow the drain policy
  fifo_seq: array [fidx_t] of seq_t;         -- line of each ready burst
  read_once: array [slot_t] of boolean;

-- HELPERS

function sadd(a: seq_t; n: 0..SEQN): seq_t;
begin
  return (a + n) % SEQN;
end;

function sdist(a: seq_t; b: seq_t): seq_t;
begin
  return (a + SEQN - b) % SEQN;
end;

function idx(s: seq_t): slot_t;
begin
  return s % SLOTS;
end;

function used(): 0..SEQN-1;
begin
  return sdist(alloc_q, free_q);
end;

function in_use(s: seq_t): boolean;
begin
  return sdist(s, free_q) < used();
end;

function slot_in_use(s: slot_t): boolean;
begin
  return (s + SLOTS - idx(free_q)) % SLOTS < used();
end;

function in_sfq(c: ctx_t): boolean;
begin
  for i: sidx_t do
    if i < sfq_count then
      if sfq[i].paired then
        if sfq[i].ctx = c then
          return true;
        end;
      end;
    end;
  end;
  return false;
end;

-- A context is free once its frame has left the join, and at once when its
-- long frame is released without a partner.
function ctx_free(c: ctx_t): boolean;
begin
  return !in_sfq(c) & !(latest_valid & latest = c & !lng[c].released);
end;

function any_ctx_free(): boolean;
begin
  return exists c: ctx_t do ctx_free(c) end;
end;

function lowest_free_ctx(): ctx_t;
begin
  for c: ctx_t do
    if ctx_free(c) then
      return c;
    end;
  end;
  error "no free context";
end;

function reads_of(s: slot_t): tcount_t;
var n: tcount_t;
begin
  n := 0;
  for i: tidx_t do
    if i < tag_count then
      if idx(tags[i].seq) = s then
        n := n + 1;
      end;
    end;
  end;
  return n;
end;

function writes_of(s: slot_t): wcount_t;
var n: wcount_t;
begin
  n := 0;
  for i: widx_t do
    if i < wq_count then
      if idx(wq[i].seq) = s then
        n := n + 1;
      end;
    end;
  end;
  return n;
end;

-- Fields that nothing reads are undefined, so equal states compare equal.
procedure tidy();
begin
  for c: ctx_t do
    if !(latest_valid & latest = c) & !in_sfq(c) then
      undefine lng[c];
    end;
  end;
  for s: slot_t do
    if !slot_in_use(s) then
      undefine bad[s];
      undefine read_once[s];
      undefine first[s];
      undefine cut[s];
    end;
  end;
  -- The free pointer does not read its tail bit at the first line of a frame.
  if used() != 0 then
    if first[idx(free_q)] then
      undefine tail;
    end;
  end;
  if !line_open then
    undefine open_seq;
    undefine open_bursts;
  end;
  if st != RD_ISSUE then
    undefine burst_q;
    undefine seq_q;
  end;
  if !ahead then
    undefine lead;
    undefine desc_lead;
  end;
  if !j_frame then
    undefine j_paired;
    undefine j_row;
    undefine j_known;
    undefine j_col;
    undefine j_held;
  end;
  if !j_frame | !j_known then
    undefine j_absent;
  end;
  for i: sidx_t do
    if i >= sfq_count then
      undefine sfq[i];
    elsif !sfq[i].paired then
      undefine sfq[i].ctx;
    end;
  end;
  for i: widx_t do
    if i >= wq_count then
      undefine wq[i];
    end;
  end;
  for i: tidx_t do
    if i >= tag_count then
      undefine tags[i];
    end;
  end;
  for i: didx_t do
    if i >= desc_count then
      undefine desc[i];
    end;
  end;
  for i: fidx_t do
    if i >= ready then
      undefine fifo_seq[i];
    end;
  end;
end;

function idle(): boolean;
begin
  return sfq_count = 0 & used() = 0 & tag_count = 0 & wq_count = 0 & !line_open &
         !req_valid & !j_frame;
end;

-- Drain policy: no new frame or line, open lines abort, the latest frame is
-- released or closed, the memory answers at once and the join never stalls.
function drain_lin(): 0..4;
begin
  return line_open ? 4 : 0;
end;

function drain_ev(): 0..4;
begin
  if line_open | !latest_valid then
    return 0;
  elsif !lng[latest].paired & !lng[latest].released then
    return 2;
  elsif !lng[latest].closed then
    return 1;
  end;
  return 0;
end;

function join_can_go(): boolean;
begin
  return (!j_frame & sfq_count > 0) |
         (j_frame & j_known & (j_held | j_absent | ready > 0));
end;

-- The ring behaves the same under a rotation of every sequence number, so the
-- state is kept with the free pointer at 0.
procedure rotate();
var k: seq_t;
var b: array [slot_t] of boolean;
var f: array [slot_t] of boolean;
var r: array [slot_t] of boolean;
var fs: array [slot_t] of boolean;
var ct: array [slot_t] of boolean;
begin
  k := free_q;
  if k != 0 then
    for c: ctx_t do
      if !isundefined(lng[c].first) then
        lng[c].first := sdist(lng[c].first, k);
      end;
    end;
    alloc_q := sdist(alloc_q, k);
    free_q := 0;
    done_q := sdist(done_q, k);
    if line_open then
      open_seq := sdist(open_seq, k);
    end;
    if st = RD_ISSUE then
      seq_q := sdist(seq_q, k);
    end;
    for i: widx_t do
      if i < wq_count then
        wq[i].seq := sdist(wq[i].seq, k);
      end;
    end;
    for i: tidx_t do
      if i < tag_count then
        tags[i].seq := sdist(tags[i].seq, k);
      end;
    end;
    for i: fidx_t do
      if i < ready then
        fifo_seq[i] := sdist(fifo_seq[i], k);
      end;
    end;
    undefine b;
    undefine r;
    undefine fs;
    undefine ct;
    for sl: slot_t do
      if !isundefined(bad[sl]) then
        b[(sl + SLOTS - idx(k)) % SLOTS] := bad[sl];
      end;
      if !isundefined(read_once[sl]) then
        r[(sl + SLOTS - idx(k)) % SLOTS] := read_once[sl];
      end;
      if !isundefined(first[sl]) then
        fs[(sl + SLOTS - idx(k)) % SLOTS] := first[sl];
      end;
      if !isundefined(cut[sl]) then
        ct[(sl + SLOTS - idx(k)) % SLOTS] := cut[sl];
      end;
      f[(sl + SLOTS - idx(k)) % SLOTS] := freeable[sl];
    end;
    bad := b;
    read_once := r;
    first := fs;
    cut := ct;
    freeable := f;
  end;
end;

-- START

startstate "reset"
begin
  undefine lng;
  undefine latest;
  latest_valid := false;
  undefine sfq;
  sfq_count := 0;
  undefine bad;
  for s: slot_t do
    freeable[s] := false;
  end;
  undefine first;
  undefine cut;
  tail := false;
  alloc_q := 0;
  free_q := 0;
  line_open := false;
  undefine open_seq;
  undefine open_bursts;
  undefine wq;
  wq_count := 0;
  done_q := 0;
  ahead := false;
  undefine lead;
  undefine desc_lead;
  st := RD_IDLE;
  line_q := 0;
  undefine burst_q;
  undefine seq_q;
  req_valid := false;
  undefine tags;
  tag_count := 0;
  inflight := 0;
  ready := 0;
  undefine desc;
  desc_count := 0;
  j_frame := false;
  undefine j_paired;
  undefine j_row;
  undefine j_known;
  undefine j_absent;
  undefine j_col;
  undefine j_held;
  undefine fifo_seq;
  undefine read_once;
  drain := false;
end;

-- CLOCK
-- One rule is one clock cycle. Its parameters are the inputs of the cycle:
--   lin   long input: 0 none, 1 start of frame, 2 start of line, 3 burst, 4 abort
--   ev    frame event: 0 none, 1 close, 2 release, 3 pair, 4 absent, never
--         in a cycle with a long beat
--   racc  memory takes the read request
--   rret  read data of the oldest accepted burst complete
--   wrsp  write response of the oldest burst
--   jact  join: 0 stalled, 1 goes on, 2 goes on and the next short start of
--         frame cuts the frame at the end of this line

ruleset lin: 0..4; ev: 0..4; racc: boolean; rret: boolean; wrsp: 0..1; jact: 0..2 do
rule "clock"
  -- cheap checks first, because most instances fail here
  (!drain | (racc = req_valid & rret = (tag_count > (req_valid ? 1 : 0)) &
             wrsp = (wq_count > 0 ? 1 : 0) & jact = (join_can_go() ? 1 : 0) &
             lin = drain_lin() & ev = drain_ev())) &
  (!racc | req_valid) &
  (!rret | tag_count > (req_valid ? 1 : 0)) &
  (wrsp = 0 | wq_count > 0) &
  (lin = 0 | ev = 0) &
  (lin != 3 | (line_open & wq_count < WR)) &
  (lin != 4 | line_open) &
  (jact != 1 | join_can_go()) &
  (jact != 2 | (j_frame & j_known & j_row < HEIGHT - 1 &
                (j_held | j_absent | (j_col = BURSTS - 1 & ready > 0)))) &
  (lin != 1 | any_ctx_free()) &
  (lin != 2 | (latest_valid & lng[latest].lines < HEIGHT)) &
  (lin != 3 | open_bursts < BURSTS) &
  (ev != 1 | (latest_valid & !lng[latest].closed)) &
  (ev != 2 | (latest_valid & !lng[latest].paired & !lng[latest].released)) &
  (ev != 3 | (sfq_count < SFQN & latest_valid & !lng[latest].paired &
              !lng[latest].released)) &
  (ev != 4 | (sfq_count < SFQN & any_ctx_free()))
==>
var
  -- queue outputs
  head_valid: boolean;
  head_paired: boolean;
  hc: ctx_t;
  head_first: seq_t;
  head_lines: lines_t;
  r_valid: boolean;
  r_paired: boolean;
  rc: ctx_t;
  r_first: seq_t;
  r_lines: lines_t;
  r_closed: boolean;
  slot_avail: boolean;

  -- join
  j_start: boolean;
  take_desc: boolean;
  taken_absent: boolean;
  consume: boolean;
  line_done: boolean;
  end_frame: boolean;
  next_line: boolean;
  hold: boolean;

  -- reader
  cut_partial: boolean;
  frame_end_line: lines_t;
  next_frame: boolean;
  k: 0..FIFO;
  look_seq: seq_t;
  look_bad: boolean;
  look_closed: boolean;
  look_done: boolean;
  in_ring: boolean;
  desc_room: boolean;
  desc_push: boolean;
  desc_absent: boolean;
  skip: boolean;
  read_start: boolean;
  load: boolean;
  load_last: boolean;
  req_free: boolean;
  room: boolean;
  st_d: rd_state_e;
  line_d: lines_t;
  burst_d: bcount_t;

  -- memory
  fill_done: boolean;
  ret: boolean;
  ret_seq: seq_t;
  rsp: boolean;
  rsp_w: wq_r;

  -- writer
  ev_close: boolean;
  ev_release: boolean;
  end_latest: boolean;
  drop_lines: boolean;
  kill_open: boolean;
  is_sol: boolean;
  store: boolean;
  abort_now: boolean;
  line_alloc: boolean;
  frame_start: boolean;
  frame_ok: boolean;
  fctx: ctx_t;
  line_bad: boolean;
  line_bad_seq: seq_t;

  -- releases and the free pointer
  end_rel: boolean;
  end_rel_seq: seq_t;
  lat_rel: boolean;
  lat_rel_seq: seq_t;
  in_tail: boolean;
  advance: boolean;

  lng_d: array [ctx_t] of entry_r;
  latest_d: ctx_t;
  pushed: sfq_r;
  sfq_push: boolean;
  s: seq_t;
begin
  -- QUEUE OUTPUTS
  head_valid := sfq_count > 0;
  head_paired := head_valid & sfq[0].paired;
  if head_paired then
    hc := sfq[0].ctx;
    head_first := lng[hc].first;
    head_lines := lng[hc].lines;
  end;
  -- The reader works on the head, or on the entry behind it while it is ahead.
  r_valid := sfq_count > (ahead ? 1 : 0);
  r_paired := false;
  if r_valid then
    r_paired := sfq[ahead ? 1 : 0].paired;
  end;
  if r_paired then
    rc := sfq[ahead ? 1 : 0].ctx;
    r_first := lng[rc].first;
    r_lines := lng[rc].lines;
    r_closed := lng[rc].closed;
  end;
  slot_avail := used() < SLOTS;

  -- JOIN
  j_start := false;
  take_desc := false;
  consume := false;
  line_done := false;
  end_frame := false;
  next_line := false;
  hold := false;
  if !j_frame then
    j_start := head_valid & jact >= 1;
  elsif !j_known then
    take_desc := !j_paired | desc_count > 0;
    if take_desc then
      taken_absent := !j_paired | desc[0];
    end;
  elsif j_held then
    if jact = 2 then
      end_frame := true;
    elsif jact = 1 then
      next_line := true;
    end;
  elsif jact >= 1 then
    if j_absent then
      line_done := true;
    elsif ready > 0 then
      consume := true;
      line_done := (j_col = BURSTS - 1);
    end;
    if line_done then
      -- the last line ends the frame at its last beat
      if j_row = HEIGHT - 1 | jact = 2 then
        end_frame := true;
      else
        hold := true;
      end;
    end;
  end;
  if consume then
    assert head_paired & fifo_seq[0] = sadd(head_first, j_row)
      "join takes a burst of another line";
  end;

  -- READER
  -- A reader that is ahead has decided every line of the ended frame.
  cut_partial := false;
  if end_frame & !ahead & st = RD_ISSUE then
    cut_partial := burst_q != 0 & tag_count > 0;
  end;
  frame_end_line := line_q + (cut_partial ? 1 : 0);

  in_ring := false;
  if st = RD_DECIDE & r_paired then
    in_ring := line_q < r_lines;
    if in_ring then
      look_seq := sadd(r_first, line_q);
      look_bad := bad[idx(look_seq)];
      look_closed := true;
      if line_open then
        look_closed := open_seq != look_seq;
      end;
      -- done is 1 to SLOTS lines past the line, SLOTS when the ring is full
      look_done := sdist(sdist(done_q, look_seq), 1) < SLOTS;
    end;
  end;
  desc_room := desc_count < DESCN;
  req_free := !req_valid | racc;
  room := inflight + ready < FIFO & inflight < FIFO;

  st_d := st;
  line_d := line_q;
  if st = RD_ISSUE then
    burst_d := burst_q;
  end;
  desc_push := false;
  desc_absent := false;
  skip := false;
  read_start := false;
  load := false;
  load_last := false;
  next_frame := false;
  if end_frame & !ahead then
    st_d := RD_IDLE;
    line_d := 0;
  else
    switch st
    case RD_IDLE:
      if r_paired then
        st_d := RD_SIZE;
      elsif r_valid then
        st_d := RD_DONE;
      end;
    case RD_SIZE:
      st_d := RD_BURSTS;
    case RD_BURSTS:
      line_d := 0;
      st_d := RD_DECIDE;
    case RD_DECIDE:
      assert r_paired "reader decides without a paired frame";
      if line_q = HEIGHT then
        st_d := RD_DONE;
      elsif desc_room then
        if in_ring then
          if look_closed & look_bad then
            desc_push := true;
            desc_absent := true;
            skip := true;
            line_d := line_q + 1;
          elsif look_closed & look_done then
            desc_push := true;
            read_start := true;
            burst_d := 0;
            st_d := RD_ISSUE;
          end;
        elsif r_closed then
          desc_push := true;
          desc_absent := true;
          line_d := line_q + 1;
        end;
      end;
    case RD_ISSUE:
      if req_free & room & tag_count < TAGN then
        load := true;
        load_last := (burst_q = BURSTS - 1);
        burst_d := burst_q + 1;
        if load_last then
          line_d := line_q + 1;
          st_d := RD_DECIDE;
        end;
      end;
    case RD_DONE:
      -- the join holds its own geometry once it has started its frame
      if !ahead & j_frame then
        next_frame := true;
        st_d := RD_IDLE;
        line_d := 0;
      end;
    endswitch;
  end;

  if read_start then
    assert look_done & !look_bad & look_closed "read before the write responses";
    assert in_use(look_seq) "read of a slot not in use";
    assert !read_once[idx(look_seq)] "ring line read twice";
    read_once[idx(look_seq)] := true;
  end;
  if load then
    assert writes_of(idx(seq_q)) = 0 "read burst overtakes a write of its slot";
  end;

  -- MEMORY
  fill_done := rret;
  if fill_done then
    ret := tags[0].last | (cut_partial & tag_count = 1);
    ret_seq := tags[0].seq;
  else
    ret := false;
  end;
  rsp := wrsp != 0;
  if rsp then
    rsp_w := wq[0];
  end;

  -- WRITER
  ev_close := ev = 1;
  ev_release := ev = 2;
  end_latest := false;
  if end_frame & head_paired & latest_valid then
    end_latest := hc = latest;
  end;
  if latest_valid then
    drop_lines := lng[latest].closed | lng[latest].released | ev_close | ev_release |
                  end_latest;
    kill_open := lng[latest].released | ev_release | end_latest;
  else
    drop_lines := true;
    kill_open := true;
  end;
  is_sol := lin = 1 | lin = 2;
  frame_start := lin = 1;
  if frame_start then
    fctx := lowest_free_ctx();
  end;
  -- A line is taken only while fewer lines than slots wait for write responses.
  if lin = 1 then
    store := slot_avail & wq_count < WR & sdist(alloc_q, done_q) < SLOTS;
  elsif lin = 2 then
    store := !drop_lines & slot_avail & wq_count < WR & sdist(alloc_q, done_q) < SLOTS;
  elsif lin = 3 then
    store := line_open & !kill_open;
  else
    store := false;
  end;
  frame_ok := frame_start & store;
  line_alloc := is_sol & store;
  abort_now := line_open & (lin = 4 | kill_open | is_sol);
  line_bad := abort_now;
  if abort_now then
    line_bad_seq := open_seq;
  end;

  -- RING WRITE BURSTS AND RESPONSES
  if rsp then
    for i: widx_t do
      if i + 1 < wq_count then
        wq[i] := wq[i + 1];
      end;
    end;
    wq_count := wq_count - 1;
    undefine wq[wq_count];
    if rsp_w.last then
      done_q := sadd(rsp_w.seq, 1);
    end;
  end;
  if abort_now then
    wq[wq_count].seq := open_seq;
    wq[wq_count].last := true;
    wq_count := wq_count + 1;
    line_open := false;
  elsif lin = 3 & store then
    wq[wq_count].seq := open_seq;
    wq[wq_count].last := (open_bursts = BURSTS - 1);
    wq_count := wq_count + 1;
    open_bursts := open_bursts + 1;
    if open_bursts = BURSTS then
      line_open := false;
    end;
  end;
  if line_alloc then
    assert writes_of(idx(alloc_q)) = 0 "slot taken with a write of its last line in flight";
    assert reads_of(idx(alloc_q)) = 0 "slot taken with a read in flight";
    line_open := true;
    open_seq := alloc_q;
    open_bursts := 0;
  end;

  -- FRAME QUEUES
  lng_d := lng;
  if latest_valid then
    latest_d := latest;
  end;
  sfq_push := false;
  end_rel := false;
  lat_rel := false;

  -- End of the frame at the join. A release marks the first slot of its
  -- range, and a frame without lines left has nothing to release.
  if end_frame & head_paired then
    lng_d[hc].closed := true;
    lng_d[hc].released := true;
    if !ahead & frame_end_line < lng[hc].lines then
      end_rel := true;
      end_rel_seq := sadd(lng[hc].first, frame_end_line);
    end;
  end;

  -- frame events
  switch ev
  case 1:
    lng_d[latest].closed := true;
  case 2:
    if latest_valid & !lng[latest].released then
      lng_d[latest].closed := true;
      lng_d[latest].released := true;
      lat_rel := lng[latest].lines > 0;
      lat_rel_seq := lng[latest].first;
    end;
  case 3:
    lng_d[latest].paired := true;
    sfq_push := true;
    pushed.ctx := latest;
    pushed.paired := true;
  case 4:
    sfq_push := true;
    undefine pushed;
    pushed.paired := false;
  endswitch;

  -- a new long frame ends the one before, which can no longer be paired
  if frame_start then
    if latest_valid then
      lng_d[latest].closed := true;
      if !lng_d[latest].paired & !lng_d[latest].released then
        lng_d[latest].released := true;
        lat_rel := lng[latest].lines > 0;
        lat_rel_seq := lng[latest].first;
      end;
    end;
    latest_d := fctx;
    lng_d[fctx].first := alloc_q;
    lng_d[fctx].lines := 0;
    lng_d[fctx].closed := !frame_ok;
    lng_d[fctx].released := false;
    lng_d[fctx].paired := false;
  end;
  if line_alloc then
    lng_d[latest_d].lines := lng_d[latest_d].lines + 1;
  end;

  lng := lng_d;
  if latest_valid | frame_start then
    latest := latest_d;
  end;
  if frame_start then
    latest_valid := true;
  end;

  if end_frame then
    assert sfq_count > 0 "frame end without a short frame";
    for i: sidx_t do
      if i + 1 < sfq_count then
        sfq[i] := sfq[i + 1];
      end;
    end;
    sfq_count := sfq_count - 1;
    undefine sfq[sfq_count];
  end;
  if sfq_push then
    assert sfq_count < SFQN "short-frame queue overflow";
    sfq[sfq_count] := pushed;
    sfq_count := sfq_count + 1;
  end;

  -- SLOT TABLE
  -- The free pointer passes a released slot as freed and stays in the tail
  -- until the first line of the next frame.
  in_tail := false;
  if used() != 0 then
    in_tail := cut[idx(free_q)];
    if !first[idx(free_q)] then
      in_tail := in_tail | tail;
    end;
  end;
  advance := (freeable[idx(free_q)] | in_tail) & used() != 0;
  if line_alloc then
    bad[idx(alloc_q)] := false;
    read_once[idx(alloc_q)] := false;
    first[idx(alloc_q)] := frame_start;
    cut[idx(alloc_q)] := false;
  end;
  if end_rel then
    assert in_use(end_rel_seq) "release of a slot not in use";
    assert !cut[idx(end_rel_seq)] "release of a slot already released";
    cut[idx(end_rel_seq)] := true;
  end;
  if lat_rel then
    assert in_use(lat_rel_seq) "release of a slot not in use";
    assert !cut[idx(lat_rel_seq)] "release of a slot already released";
    cut[idx(lat_rel_seq)] := true;
  end;
  -- Marks name a slot by its index. A slot of a free line is not read again
  -- before its next allocation clears the mark, so the model drops it.
  if line_bad & slot_in_use(idx(line_bad_seq)) then
    assert in_use(line_bad_seq) "bad mark lands on a newer line";
    bad[idx(line_bad_seq)] := true;
  end;

  if advance then
    assert reads_of(idx(free_q)) = 0 "slot freed with a read in flight";
    freeable[idx(free_q)] := false;
    tail := in_tail;
  end;
  if skip then
    assert in_use(look_seq) "skip of a slot not in use";
    freeable[idx(look_seq)] := true;
  end;
  if ret then
    assert in_use(ret_seq) "return of a slot not in use";
    assert reads_of(idx(ret_seq)) = 1 "slot marked free with another read in flight";
    freeable[idx(ret_seq)] := true;
  end;
  if line_alloc then
    alloc_q := sadd(alloc_q, 1);
  end;
  if advance then
    free_q := sadd(free_q, 1);
  end;

  -- READ REQUEST, TAGS AND READ FIFO
  if req_free then
    req_valid := load;
  end;
  if cut_partial then
    tags[tag_count - 1].last := true;
  end;
  if fill_done then
    if ready >= 0 then
      fifo_seq[ready] := tags[0].seq;
    end;
    for i: tidx_t do
      if i + 1 < tag_count then
        tags[i] := tags[i + 1];
      end;
    end;
    tag_count := tag_count - 1;
    undefine tags[tag_count];
  end;
  if load then
    tags[tag_count].seq := seq_q;
    tags[tag_count].last := load_last;
    tag_count := tag_count + 1;
  end;
  if end_frame & ahead then
    -- the bursts reserved before the reader went ahead belong to the ended frame
    inflight := inflight + (load ? 1 : 0) - (fill_done ? 1 : 0);
    ready := ready + (fill_done ? 1 : 0);
    lead := lead + (load ? 1 : 0);
    k := inflight + ready - lead;
    for i: fidx_t do
      if i + k < ready then
        fifo_seq[i] := fifo_seq[i + k];
      else
        undefine fifo_seq[i];
      end;
    end;
    ready := ready - k;
  elsif end_frame then
    -- everything reserved belongs to the ended frame
    inflight := inflight - (fill_done ? 1 : 0);
    ready := -inflight;
    undefine fifo_seq;
  else
    inflight := inflight + (load ? 1 : 0) - (fill_done ? 1 : 0);
    ready := ready + (fill_done ? 1 : 0);
    if consume then
      for i: fidx_t do
        if i + 1 < ready then
          fifo_seq[i] := fifo_seq[i + 1];
        end;
      end;
      ready := ready - 1;
      undefine fifo_seq[FIFO - 1];
    end;
    if ahead & load then
      lead := lead + 1;
    end;
  end;
  if next_frame then
    lead := 0;
  end;

  -- DESCRIPTORS
  if end_frame & ahead then
    -- the descriptors pushed before the reader went ahead belong to the ended frame
    if desc_push then
      desc[desc_count] := desc_absent;
      desc_count := desc_count + 1;
      desc_lead := desc_lead + 1;
    end;
    for i: didx_t do
      if i + desc_count - desc_lead < desc_count then
        desc[i] := desc[i + desc_count - desc_lead];
      end;
    end;
    desc_count := desc_lead;
  elsif end_frame then
    desc_count := 0;
  else
    if take_desc & j_paired then
      assert desc_count > 0 "descriptor underflow";
      for i: didx_t do
        if i + 1 < desc_count then
          desc[i] := desc[i + 1];
        end;
      end;
      desc_count := desc_count - 1;
    end;
    if desc_push then
      desc[desc_count] := desc_absent;
      desc_count := desc_count + 1;
      if ahead then
        desc_lead := desc_lead + 1;
      end;
    end;
  end;
  if next_frame then
    desc_lead := 0;
  end;

  -- READER REGISTERS
  if read_start then
    seq_q := look_seq;
  end;
  ahead := (ahead | next_frame) & !end_frame;
  st := st_d;
  line_q := line_d;
  if st_d = RD_ISSUE then
    burst_q := burst_d;
  end;

  -- JOIN REGISTERS
  if j_start then
    j_frame := true;
    j_paired := head_paired;
    j_row := 0;
    j_known := false;
    j_col := 0;
    j_held := false;
  end;
  if take_desc then
    j_known := true;
    j_absent := taken_absent;
  end;
  if consume then
    j_col := j_col + 1;
  end;
  if hold then
    j_held := true;
  end;
  if next_line then
    j_row := j_row + 1;
    j_col := 0;
    j_known := false;
    j_held := false;
  end;
  if end_frame then
    j_frame := false;
  end;

  if drain & idle() then
    drain := false;
  end;
  tidy();
  rotate();
end;
endruleset;

-- From any state the drain policy must reach the idle state. A drain that
-- stops short of it leaves a state whose only successor is itself, which the
-- verifier reports as a deadlock.
rule "drain"
  !drain
==>
begin
  drain := true;
end;

-- CHECKS

invariant "read FIFO not overrun"
  inflight + ready <= FIFO & ready >= -inflight;

invariant "one read tag a burst in flight"
  tag_count = inflight;

-- The shared select names the reader's frame, and the join takes its geometry at its start.
invariant "reader ahead only while the join holds its frame's geometry"
  !ahead | (j_frame & sfq_count > 0);

invariant "join takes no burst or descriptor of the reader's frame"
  !ahead | (inflight + ready >= lead & desc_count >= desc_lead);
