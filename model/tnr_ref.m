-- Reference buffers A and B of inu_tnr against an AXI memory, message level.

const
  ROWS: 2;                      -- HEIGHT, one burst a row
  RD_FIFO: 2;                   -- reference read FIFO, in bursts
  WR_DEPTH: 2;                  -- reference writes in flight

type
  buf_t: 0..1;
  row_t: 0..ROWS-1;
  rcount_t: 0..ROWS;
  dy_t: -1..1;                  -- row offset, clamped into the frame
  rfifo_t: 0..RD_FIFO;
  rq_t: 0..RD_FIFO-1;
  wq_t: 0..WR_DEPTH-1;
  wq_count_t: 0..WR_DEPTH;

  wreq_r: record
    buf: buf_t;
    row: row_t;
    old: boolean;               -- a newer frame has taken the buffer
  end;

  rreq_r: record
    buf: buf_t;
    row: row_t;
    dropped: boolean;           -- its frame has ended
    nxt: boolean;               -- read ahead for the next frame
    done: boolean;
    val: boolean;
  end;

var
  -- frame at the temporal filter
  active: boolean;
  wbuf: buf_t;                  -- written by this frame, read by the next
  bypass: boolean;
  dy: dy_t;
  out_row: rcount_t;            -- rows of the last frame that left the filter
  wr_row: rcount_t;             -- rows whose write is issued
  prev_bad: boolean;            -- the next frame must bypass

  -- per buffer, for the frame that writes it
  cnt: array [buf_t] of rcount_t;              -- rows with their write response
  werr: array [buf_t] of array [row_t] of boolean;

  -- reader and read FIFO
  rd_i: rcount_t;               -- output rows whose reference row is requested
  fifo: rfifo_t;
  res: rfifo_t;

  -- reads of the next frame, issued before it starts at the filter
  ahead: boolean;
  ah_dy: dy_t;
  ah_i: rcount_t;
  ah_fifo: rfifo_t;

  -- memory, ID 1, true where a row holds the data of its buffer's writer
  mem: array [buf_t] of array [row_t] of boolean;
  wq: array [wq_t] of wreq_r;
  wq_count: wq_count_t;
  wq_perf: wq_count_t;
  rq: array [rq_t] of rreq_r;
  rq_count: rfifo_t;

function clamp_row(y: rcount_t; d: dy_t): row_t;
begin
  if y + d < 0 then
    return 0;
  elsif y + d > ROWS - 1 then
    return ROWS - 1;
  else
    return y + d;
  end;
end;

function ref_row(y: rcount_t): row_t;
begin
  return clamp_row(y, dy);
end;

function rbuf(): buf_t;
begin
  return 1 - wbuf;
end;

procedure end_frame();
begin
  for i: rq_t do
    if i < rq_count then
      if !rq[i].nxt then
        rq[i].dropped := true;
      end;
    end;
  end;
  res := res - fifo;
  fifo := 0;
  active := false;
  undefine bypass;
  undefine dy;
  undefine rd_i;
end;

procedure drop_ahead();
begin
  for i: rq_t do
    if i < rq_count then
      if rq[i].nxt then
        rq[i].dropped := true;
        rq[i].nxt := false;
      end;
    end;
  end;
  res := res - ah_fifo;
  ah_fifo := 0;
  ahead := false;
  undefine ah_dy;
  undefine ah_i;
end;

startstate "reset"
begin
  active := false;
  wbuf := 0;
  undefine bypass;
  undefine dy;
  out_row := 0;
  wr_row := 0;
  prev_bad := true;             -- first frame after enable
  for b: buf_t do
    cnt[b] := 0;
    for r: row_t do
      werr[b][r] := false;
      mem[b][r] := false;
    end;
  end;
  undefine rd_i;
  fifo := 0;
  res := 0;
  ahead := false;
  undefine ah_dy;
  undefine ah_i;
  ah_fifo := 0;
  undefine wq;
  wq_count := 0;
  wq_perf := 0;
  undefine rq;
  rq_count := 0;
end;

-- READ AHEAD
-- Once the frame at the filter has requested all of its rows, or reads none,
-- the next frame may start reading the buffer that this frame writes, if
-- nothing known yet makes it bypass. The reads keep the gating of the frame
-- that writes the buffer.

ruleset d: dy_t do
  rule "reads start ahead"
    !ahead & !prev_bad &
    (!active | bypass | rd_i = ROWS) &
    forall r: row_t do !werr[wbuf][r] end
  ==>
  begin
    ahead := true;
    ah_dy := d;
    ah_i := 0;
  end;
endruleset;

rule "reference read ahead"
  ahead & ah_i < ROWS & res < RD_FIFO &
  cnt[wbuf] > clamp_row(ah_i, ah_dy)
==>
begin
  rq[rq_count].buf := wbuf;
  rq[rq_count].row := clamp_row(ah_i, ah_dy);
  rq[rq_count].dropped := false;
  rq[rq_count].nxt := true;
  rq[rq_count].done := false;
  undefine rq[rq_count].val;
  rq_count := rq_count + 1;
  res := res + 1;
  ah_i := ah_i + 1;
end;

-- FRAME START
-- The new frame takes the other buffer for writing, and its count starts
-- again before any read of the next frame can look at it. A frame that has
-- read ahead keeps its reads when it is filtered and drops them when it
-- bypasses.

ruleset d: dy_t; byp: boolean do
  rule "frame start at the temporal filter"
    !active & wr_row = out_row &
    (byp | !prev_bad) &
    (byp | forall r: row_t do !werr[1 - wbuf][r] end) &
    (!ahead | d = ah_dy)
  ==>
  begin
    if ahead & byp then
      drop_ahead();
    end;
    wbuf := 1 - wbuf;
    cnt[wbuf] := 0;
    for r: row_t do
      werr[wbuf][r] := false;
      mem[wbuf][r] := false;
    end;
    for i: wq_t do
      if i < wq_count then
        if wq[i].buf = wbuf then
          wq[i].old := true;
        end;
      end;
    end;
    active := true;
    bypass := byp;
    dy := d;
    out_row := 0;
    wr_row := 0;
    rd_i := 0;
    prev_bad := false;
    if ahead then
      for i: rq_t do
        if i < rq_count then
          rq[i].nxt := false;
        end;
      end;
      rd_i := ah_i;
      fifo := ah_fifo;
      ahead := false;
      undefine ah_dy;
      undefine ah_i;
      ah_fifo := 0;
    end;
  end;
endruleset;

-- READER

rule "reference read"
  active & !bypass & rd_i < ROWS & res < RD_FIFO &
  cnt[rbuf()] > ref_row(rd_i)
==>
begin
  rq[rq_count].buf := rbuf();
  rq[rq_count].row := ref_row(rd_i);
  rq[rq_count].dropped := false;
  rq[rq_count].nxt := false;
  rq[rq_count].done := false;
  undefine rq[rq_count].val;
  rq_count := rq_count + 1;
  res := res + 1;
  rd_i := rd_i + 1;
end;

-- OUTPUT AND WRITE-BACK

rule "filter takes a row"
  active & out_row < ROWS & (bypass | fifo > 0)
==>
begin
  if !bypass then
    fifo := fifo - 1;
    res := res - 1;
  end;
  out_row := out_row + 1;
end;

rule "frame ends"
  active & out_row = ROWS
==>
begin
  end_frame();
end;

-- A frame cut short leaves reads behind, and the reads ahead go with them
rule "frame cut short"
  active & out_row > 0 & out_row < ROWS
==>
begin
  end_frame();
  if ahead then
    drop_ahead();
  end;
  prev_bad := true;
end;

rule "reference write"
  wr_row < out_row & wq_count < WR_DEPTH
==>
begin
  assert forall i: rq_t do
    i < rq_count -> rq[i].dropped | rq[i].buf != wbuf | rq[i].row != wr_row
  end "reference write meets a live read";
  wq[wq_count].buf := wbuf;
  wq[wq_count].row := wr_row;
  wq[wq_count].old := false;
  wq_count := wq_count + 1;
  wr_row := wr_row + 1;
end;

-- MEMORY
-- Writes of one ID are performed and answered in order. Reads are answered
-- in order but performed at any time after their request, and nothing orders
-- a read against a write.

rule "memory performs reference write"
  wq_perf < wq_count
==>
begin
  mem[wq[wq_perf].buf][wq[wq_perf].row] := !wq[wq_perf].old;
  wq_perf := wq_perf + 1;
end;

ruleset err: boolean do
  rule "reference write response"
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
    if !w.old then
      assert cnt[w.buf] = w.row "write response out of row order";
      cnt[w.buf] := cnt[w.buf] + 1;
      if err then
        werr[w.buf][w.row] := true;
      end;
    end;
  end;
endruleset;

ruleset i: rq_t do
  rule "memory performs reference read"
    i < rq_count & !rq[i].done
  ==>
  begin
    rq[i].val := mem[rq[i].buf][rq[i].row];
    rq[i].done := true;
  end;
endruleset;

rule "reference read data"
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
  if r.dropped then
    res := res - 1;
  else
    -- a row whose write failed is used as a failed read, so its data are free
    assert r.val | werr[r.buf][r.row] "reference read older than the last write";
    if r.nxt then
      ah_fifo := ah_fifo + 1;
    else
      fifo := fifo + 1;
    end;
  end;
end;

invariant "reservation covers reads in flight and ready data"
  res = fifo + ah_fifo + rq_count;

liveness "every frame finishes and every write is answered"
  !active & !ahead & wq_count = 0 & rq_count = 0 & wr_row = out_row;
