-- Page ownership messages

const
  PORTS: 2;
  BANKS: 2;
  PAGES_PER_BANK: 2;
  PAGES: 4;
  FRAMES: 3;
  CELLS: 2;
  RECLAIM_CHAINS: 2;
  RELEASE_DEPTH: 4;

  -- stimulus budget
  ABORTS: 1;
  FLUSHES: 1;
  LINK_ERRORS: 1;
  LINK_ERROR_FRAME: 3;
  SWEEPS: 1;

type
  port_t: 0..PORTS-1;
  bank_t: 0..BANKS-1;
  page_t: 0..PAGES-1;
  link_t: 0..PAGES;
  frame_t: 0..FRAMES-1;
  owner_t: 0..FRAMES;
  cell_t: 0..CELLS-1;
  count_t: 0..CELLS;
  epoch_t: 0..1;
  refcount_t: 0..PORTS+1;
  chain_t: 0..RECLAIM_CHAINS-1;
  fifo_count_t: 0..FRAMES;
  release_count_t: 0..RELEASE_DEPTH;

  lone_t: enum {LONE_WAIT, LONE_NO, LONE_YES};
  writer_end_t: enum {END_NONE, END_SENT, END_DONE};
  sweep_t: enum {SWEEP_IDLE, SWEEP_WAIT, SWEEP_SCAN};

  page_state_t: record
    allocated: boolean;
    epoch: epoch_t;
  end;

  link_entry_t: record
    next: link_t;
    pending: boolean;
    bad: boolean;
  end;

  cell_tag_t: record
    frame: frame_t;
    cell: cell_t;
  end;

  frame_rec_t: record
    placed: count_t;
    committed: count_t;
    ended: boolean;
    cut: boolean;
    epoch: epoch_t;
    page: array [cell_t] of page_t;
    handed: boolean;
    initialized: boolean;
    enqueued: array [port_t] of boolean;
    writer_end: writer_end_t;
    final: count_t;
    flushed: refcount_t;
    released: boolean;
  end;

  queue_t: record
    count: fifo_count_t;
    entry: array [frame_t] of frame_t;
  end;

  head_request_t: record
    valid: boolean;
    head: page_t;
  end;

  init_request_t: record
    valid: boolean;
    head: page_t;
    refcount: refcount_t;
    writing: boolean;
  end;

  end_request_t: record
    valid: boolean;
    head: page_t;
    cells: count_t;
    aborted: boolean;
  end;

  frame_state_t: record
    refcount: refcount_t;
    writing: boolean;
    aborted: boolean;
    lone: boolean;
  end;

  release_t: record
    head: page_t;
    cells: count_t;
    head_only: boolean;
  end;

  walker_t: record
    busy: boolean;
    head: page_t;
    frame: frame_t;
    shared: boolean;
    bound: boolean;
    cells: count_t;
    lone: lone_t;
    page: array [cell_t] of page_t;
    read: count_t;
    linked: cell_t;
    freed: count_t;
    broken: boolean;
    aborted: boolean;
  end;

  chain_rec_t: record
    busy: boolean;
    head: page_t;
    frame: frame_t;
    cells: count_t;
    pos: cell_t;
    cur: page_t;
    stopped: boolean;
  end;

const
  NULL_PAGE: PAGES;
  NO_FRAME: FRAMES;

var
  -- memories
  page_state: array [page_t] of page_state_t;
  link: array [page_t] of link_entry_t;
  data: array [page_t] of cell_tag_t;
  frame_state: array [page_t] of frame_state_t;
  descriptor: array [page_t] of count_t;

  -- allocator
  bump: array [bank_t] of 0..PAGES_PER_BANK;
  held: array [page_t] of boolean;

  -- write contexts and ghost frame records
  owner: array [page_t] of owner_t;
  frame: array [frame_t] of frame_rec_t;
  epoch: epoch_t;
  in_epoch: array [epoch_t] of fifo_count_t;

  -- queue unit
  enqueue_fifo: queue_t;
  enqueue_busy: boolean;
  enqueue_frame: frame_t;
  enqueue_next: 0..PORTS;
  queue: array [port_t] of queue_t;
  flushing: array [port_t] of boolean;

  -- frame-state pipeline requests
  init_request: init_request_t;
  grant_request: array [port_t] of head_request_t;
  finish_request: array [port_t] of head_request_t;
  end_request: array [port_t] of end_request_t;
  flush_request: head_request_t;

  -- egress and reclaim
  walker: array [port_t] of walker_t;
  release_fifo: array [0..RELEASE_DEPTH-1] of release_t;
  release_count: release_count_t;
  chain: array [chain_t] of chain_rec_t;

  -- leak sweep
  sweep: sweep_t;
  sweep_old: epoch_t;

  -- stimulus left
  aborts_left: 0..ABORTS;
  flushes_left: 0..FLUSHES;
  link_errors_left: 0..LINK_ERRORS;
  sweeps_left: 0..SWEEPS;

-- Frame script: port 0 sends a multicast store-and-forward frame, port 1 a
-- unicast store-and-forward frame and then a cut-through frame, both to queue 0.

function Source(f: frame_t): port_t;
begin
  if f = 0 then return 0; else return 1; end;
end;

function Cells(f: frame_t): count_t;
begin
  return 2;
end;

function CutThrough(f: frame_t): boolean;
begin
  return f = 2;
end;

function Destined(f: frame_t; q: port_t): boolean;
begin
  if f = 0 then return true; else return q = 0; end;
end;

function Copies(f: frame_t): refcount_t;
var n: refcount_t;
begin
  n := 0;
  for q: port_t do
    if Destined(f, q) then n := n + 1; end;
  end;
  return n;
end;

function Shared(f: frame_t): boolean;
begin
  return Copies(f) > 1 | CutThrough(f);
end;

function BankOf(p: page_t): bank_t;
begin
  return p / PAGES_PER_BANK;
end;

function IndexOf(p: page_t): 0..PAGES_PER_BANK-1;
begin
  return p % PAGES_PER_BANK;
end;

function Head(f: frame_t): page_t;
begin
  return frame[f].page[0];
end;

-- Allocator

function Allocatable(p: page_t): boolean;
begin
  return (IndexOf(p) < bump[BankOf(p)] & held[p]) | IndexOf(p) = bump[BankOf(p)];
end;

function AnyAllocatable(): boolean;
begin
  return exists p: page_t do Allocatable(p) end;
end;

-- Take a cached page before the bump region, lowest bank first. The lowest
-- free index stands for the cache head.
function PickPage(): page_t;
begin
  for i: page_t do
    if IndexOf(i) < bump[BankOf(i)] & held[i] then
      return i;
    end;
  end;
  for b: bank_t do
    if bump[b] < PAGES_PER_BANK then
      return b * PAGES_PER_BANK + bump[b];
    end;
  end;
  error "no page to allocate";
end;

procedure Allocate(p: page_t; f: frame_t);
begin
  -- take the page from the bump region or the free list
  if IndexOf(p) = bump[BankOf(p)] then
    bump[BankOf(p)] := bump[BankOf(p)] + 1;
    page_state[p].allocated := false;
    undefine page_state[p].epoch;
  else
    assert held[p] "allocation of a page the allocator does not hold";
  end;

  -- check against the page-state audit
  assert !page_state[p].allocated "double allocation";
  assert owner[p] = NO_FRAME "allocation of a live page";

  page_state[p].allocated := true;
  page_state[p].epoch := frame[f].epoch;
  held[p] := false;
  owner[p] := f;
  undefine link[p].next;
  link[p].pending := false;
  link[p].bad := false;
end;

procedure FreePage(p: page_t; f: frame_t);
var e: epoch_t;
begin
  assert !frame[f].released "page freed after its head page";
  assert owner[p] = f "page freed on behalf of a frame that does not own it";
  assert page_state[p].allocated "double free";
  assert !link[p].pending "page freed with a chain write pending";

  page_state[p].allocated := false;
  undefine page_state[p].epoch;
  owner[p] := NO_FRAME;
  held[p] := true;
  undefine link[p];
  undefine data[p];

  -- release the frame with its head page
  if p = Head(f) then
    e := frame[f].epoch;
    in_epoch[e] := in_epoch[e] - 1;
    undefine frame[f].epoch;
    undefine frame[f].page;
    undefine frame[f].committed;
    undefine frame[f].final;
    undefine frame[f].enqueued;
    undefine frame[f].handed;
    undefine frame[f].initialized;
    undefine frame[f].writer_end;
    undefine frame[f].flushed;
    frame[f].released := true;
  end;
end;

procedure FreeLeak(p: page_t);
begin
  assert owner[p] != NO_FRAME "sweep frees a free page";
  assert frame[owner[p]].released "sweep frees a page of a live frame";
  assert !link[p].pending "sweep frees a page with a chain write pending";

  page_state[p].allocated := false;
  undefine page_state[p].epoch;
  owner[p] := NO_FRAME;
  held[p] := true;
  undefine link[p];
  undefine data[p];
end;

-- Release path

procedure PushRelease(h: page_t; cells: count_t; head_only: boolean);
begin
  assert release_count < RELEASE_DEPTH "release FIFO overflow";
  release_fifo[release_count].head := h;
  release_fifo[release_count].cells := cells;
  release_fifo[release_count].head_only := head_only;
  release_count := release_count + 1;
end;

procedure CheckRelease(h: page_t);
begin
  if frame_state[h].refcount = 0 then
    assert !frame_state[h].writing "frame released with its writer active";
    PushRelease(h, descriptor[h], frame_state[h].lone);
    undefine frame_state[h];
    undefine descriptor[h];
  end;
end;

procedure FrameStateEntry(h: page_t);
begin
  assert !isundefined(frame_state[h].refcount) "frame-state request for an uninitialized entry";
  assert frame_state[h].refcount > 0 "frame-state request for a released frame";
end;

-- Writer

function Previous(f: frame_t): owner_t;
var g: owner_t;
begin
  g := NO_FRAME;
  for e: frame_t do
    if e < f & Source(e) = Source(f) then g := e; end;
  end;
  return g;
end;

function Startable(f: frame_t): boolean;
begin
  return Previous(f) = NO_FRAME | frame[Previous(f)].ended;
end;

-- A frame goes to the enqueue FIFO after the previous frame of its ingress
-- port, so a cut-through frame cannot pass a store-and-forward frame whose
-- last link write is still queued.
function InTurn(f: frame_t): boolean;
begin
  return Previous(f) = NO_FRAME | frame[Previous(f)].released
         | frame[Previous(f)].cut | frame[Previous(f)].handed;
end;

procedure Recommit(f: frame_t);
begin
  while frame[f].committed < frame[f].placed
        & !link[frame[f].page[frame[f].committed - 1]].pending do
    frame[f].committed := frame[f].committed + 1;
  end;
end;

procedure HandToQueue(f: frame_t);
begin
  assert enqueue_fifo.count < FRAMES "enqueue FIFO overflow";
  enqueue_fifo.entry[enqueue_fifo.count] := f;
  enqueue_fifo.count := enqueue_fifo.count + 1;
  frame[f].handed := true;
end;

procedure CutFrame(f: frame_t);
begin
  frame[f].ended := true;
  frame[f].cut := true;
  if !CutThrough(f) & frame[f].placed > 0 then
    PushRelease(Head(f), frame[f].placed, false);
  end;
end;

ruleset f: frame_t do
  rule "place cell"
    Startable(f) & !frame[f].ended & AnyAllocatable()
  ==>
  var c: cell_t;
      p: page_t;
  begin
    c := frame[f].placed;
    p := PickPage();

    -- count the frame in its epoch from its first cell
    if c = 0 then
      frame[f].epoch := epoch;
      in_epoch[epoch] := in_epoch[epoch] + 1;
    end;

    Allocate(p, f);
    data[p].frame := f;
    data[p].cell := c;
    frame[f].page[c] := p;
    frame[f].placed := c + 1;

    -- link the previous page to this one
    if c > 0 then
      link[frame[f].page[c - 1]].next := p;
      link[frame[f].page[c - 1]].pending := true;
      link[frame[f].page[c - 1]].bad := false;
    else
      frame[f].committed := 1;
    end;

    if frame[f].placed = Cells(f) then
      frame[f].ended := true;
    end;

  end;
endruleset;

ruleset f: frame_t do
  rule "bad cell"
    aborts_left > 0 & CutThrough(f) & Startable(f) & !frame[f].ended & frame[f].placed > 0
    & release_count < RELEASE_DEPTH
  ==>
  begin
    aborts_left := aborts_left - 1;
    CutFrame(f);
  end;

  rule "refuse cell"
    Startable(f) & !frame[f].ended & !AnyAllocatable()
    & release_count < RELEASE_DEPTH
  ==>
  begin
    CutFrame(f);
  end;

  rule "cut-through enqueue"
    CutThrough(f) & frame[f].placed > 0 & !frame[f].released
    & !frame[f].handed & InTurn(f)
  ==>
  begin
    HandToQueue(f);
  end;

  rule "store-and-forward frame end"
    !CutThrough(f) & frame[f].ended & !frame[f].cut & !frame[f].released
    & !frame[f].handed
    & frame[f].committed = frame[f].placed & InTurn(f)
  ==>
  begin
    descriptor[Head(f)] := Cells(f);
    frame[f].final := Cells(f);
    HandToQueue(f);
  end;

  -- A cut-through writer learns a few cycles late that its last copy was
  -- flushed, so cells may still be placed before it stops.
  rule "cut-through writer stop"
    CutThrough(f) & frame[f].placed > 0 & !frame[f].ended
    & frame[f].flushed = Copies(f)
  ==>
  begin
    CutFrame(f);
  end;

  -- The writer end waits for the frame's init, or it can reach the
  -- frame-state pipeline while the frame still sits in the enqueue FIFO.
  rule "cut-through writer end"
    CutThrough(f) & frame[f].placed > 0 & frame[f].ended & !frame[f].released
    & frame[f].writer_end = END_NONE
    & frame[f].committed = frame[f].placed
    & frame[f].initialized
    & !end_request[Source(f)].valid
  ==>
  begin
    end_request[Source(f)].valid := true;
    end_request[Source(f)].head := Head(f);
    end_request[Source(f)].cells := frame[f].placed;
    end_request[Source(f)].aborted := frame[f].cut;
    frame[f].writer_end := END_SENT;
  end;
endruleset;

ruleset p: page_t do
  rule "chain write done"
    owner[p] != NO_FRAME & link[p].pending
  ==>
  begin
    link[p].pending := false;
    Recommit(owner[p]);
  end;

  rule "uncorrectable link"
    link_errors_left > 0 & owner[p] != NO_FRAME
    & (LINK_ERROR_FRAME = NO_FRAME | owner[p] = LINK_ERROR_FRAME)
    & !isundefined(link[p].next) & !link[p].pending
  ==>
  begin
    link_errors_left := link_errors_left - 1;
    link[p].bad := true;
  end;
endruleset;

-- Queue unit

procedure PopFrame(var fifo: queue_t; var f: frame_t);
begin
  f := fifo.entry[0];
  for i: frame_t do
    if i + 1 < fifo.count then
      fifo.entry[i] := fifo.entry[i + 1];
    end;
  end;
  fifo.count := fifo.count - 1;
  undefine fifo.entry[fifo.count];
end;

function NextQueue(f: frame_t; from: 0..PORTS): 0..PORTS;
var q: 0..PORTS;
begin
  q := from;
  while q < PORTS & !Destined(f, q) do
    q := q + 1;
  end;
  return q;
end;

rule "enqueue take frame"
  !enqueue_busy & enqueue_fifo.count > 0 & !init_request.valid
==>
var f: frame_t;
begin
  PopFrame(enqueue_fifo, f);

  -- initialize the frame state of a shared frame
  if Shared(f) then
    init_request.valid := true;
    init_request.head := Head(f);
    init_request.refcount := Copies(f) + (CutThrough(f) ? 1 : 0);
    init_request.writing := CutThrough(f);
  end;

  enqueue_busy := true;
  enqueue_frame := f;
  enqueue_next := NextQueue(f, 0);
end;

-- Copies of a shared frame appear only once its init was taken, so no grant
-- can reach the frame-state pipeline ahead of the init.
rule "enqueue copy"
  enqueue_busy
  & (!Shared(enqueue_frame) | frame[enqueue_frame].initialized)
==>
var q: port_t;
begin
  q := enqueue_next;

  -- check per-queue order of each ingress port's frames
  for g: frame_t do
    if g < enqueue_frame & Source(g) = Source(enqueue_frame) & Destined(g, q)
       & !frame[g].cut & !frame[g].released then
      assert frame[g].enqueued[q] "frames of one ingress port reach a queue out of order";
    end;
  end;

  assert queue[q].count < FRAMES "queue overflow";
  queue[q].entry[queue[q].count] := enqueue_frame;
  queue[q].count := queue[q].count + 1;
  frame[enqueue_frame].enqueued[q] := true;

  enqueue_next := NextQueue(enqueue_frame, q + 1);
  if enqueue_next = PORTS then
    enqueue_busy := false;
    undefine enqueue_frame;
    undefine enqueue_next;
  end;
end;

-- Only queue 0 is flushed, it holds a copy of every frame.
rule "flush start"
  flushes_left > 0 & !flushing[0]
==>
begin
  flushes_left := flushes_left - 1;
  flushing[0] := true;
end;

ruleset q: port_t do
  rule "grant"
    !walker[q].busy & queue[q].count > 0 & !flushing[q]
    & !grant_request[q].valid
  ==>
  var f: frame_t;
  begin
    PopFrame(queue[q], f);

    walker[q].busy := true;
    walker[q].head := Head(f);
    walker[q].frame := f;
    walker[q].shared := Shared(f);
    walker[q].bound := CutThrough(f) & frame[f].writer_end != END_DONE;
    if walker[q].bound then
      undefine walker[q].cells;
      walker[q].aborted := false;
    else
      walker[q].cells := frame[f].final;
      walker[q].aborted := frame[f].cut;
    end;
    walker[q].page[0] := Head(f);
    walker[q].read := 0;
    walker[q].linked := 0;
    walker[q].freed := 1;
    walker[q].broken := false;

    -- ask for the lone decision of a shared copy
    if Shared(f) then
      walker[q].lone := LONE_WAIT;
      grant_request[q].valid := true;
      grant_request[q].head := Head(f);
    else
      walker[q].lone := LONE_YES;
    end;
  end;

  rule "flush copy"
    flushing[q] & queue[q].count > 0 & !flush_request.valid
    & release_count < RELEASE_DEPTH
  ==>
  var f: frame_t;
  begin
    PopFrame(queue[q], f);
    if CutThrough(f) then
      frame[f].flushed := frame[f].flushed + 1;
    end;
    if Shared(f) then
      flush_request.valid := true;
      flush_request.head := Head(f);
    else
      PushRelease(Head(f), frame[f].final, false);
    end;
  end;

  rule "flush done"
    flushing[q] & queue[q].count = 0
  ==>
  begin
    flushing[q] := false;
  end;
endruleset;

-- Walker helpers

function Readable(q: port_t): count_t;
begin
  alias w: walker[q] do
    if !w.bound then
      return w.cells;
    elsif frame[w.frame].writer_end = END_NONE then
      return frame[w.frame].committed;
    else
      return w.read;
    end;
  end;
end;

function Freeable(q: port_t): boolean;
begin
  alias w: walker[q] do
    return w.lone = LONE_YES & w.freed < CELLS & w.read > w.freed
           & (w.linked > w.freed | (!w.bound & w.freed + 1 = w.cells));
  end;
end;

-- A lone walker frees a page as soon as it has its data and next pointer.
procedure FreeBehind(q: port_t);
begin
  while walker[q].busy & Freeable(q) do
    FreePage(walker[q].page[walker[q].freed], walker[q].frame);
    walker[q].freed := walker[q].freed + 1;
  end;
end;

-- Frame-state pipeline, one request at a time from any requester

rule "frame state init"
  init_request.valid
==>
begin
  alias h: init_request.head do
    frame_state[h].refcount := init_request.refcount;
    frame_state[h].writing := init_request.writing;
    frame_state[h].aborted := false;
    frame_state[h].lone := false;
    frame[owner[h]].initialized := true;
  end;
  undefine init_request;
  init_request.valid := false;
end;

ruleset q: port_t do
  rule "frame state grant"
    grant_request[q].valid
  ==>
  var h: page_t;
      lone: boolean;
  begin
    h := grant_request[q].head;
    FrameStateEntry(h);
    lone := frame_state[h].refcount - (frame_state[h].writing ? 1 : 0) = 1;
    frame_state[h].lone := lone;

    -- answer the walker
    if !walker[q].busy | walker[q].head != h | walker[q].lone != LONE_WAIT then
      error "lone answer for a walker that does not wait for it";
    end;
    walker[q].lone := lone ? LONE_YES : LONE_NO;
    FreeBehind(q);

    undefine grant_request[q];
    grant_request[q].valid := false;
  end;

  rule "frame state finish"
    finish_request[q].valid
  ==>
  var h: page_t;
  begin
    h := finish_request[q].head;
    FrameStateEntry(h);
    frame_state[h].refcount := frame_state[h].refcount - 1;
    CheckRelease(h);
    undefine finish_request[q];
    finish_request[q].valid := false;
  end;

  rule "frame state writer end"
    end_request[q].valid & release_count < RELEASE_DEPTH
  ==>
  var h: page_t;
      f: frame_t;
  begin
    h := end_request[q].head;
    FrameStateEntry(h);
    assert frame_state[h].writing "writer end for a frame without a writer";
    f := owner[h];

    frame_state[h].writing := false;
    frame_state[h].aborted := frame_state[h].aborted | end_request[q].aborted;
    frame_state[h].refcount := frame_state[h].refcount - 1;
    descriptor[h] := end_request[q].cells;
    frame[f].final := end_request[q].cells;
    frame[f].writer_end := END_DONE;

    -- notify the walkers bound to this frame
    for w: port_t do
      if walker[w].busy & walker[w].head = h & walker[w].bound then
        walker[w].bound := false;
        walker[w].cells := end_request[q].cells;
        walker[w].aborted := end_request[q].aborted;
        FreeBehind(w);
      end;
    end;

    CheckRelease(h);
    undefine end_request[q];
    end_request[q].valid := false;
  end;
endruleset;

rule "frame state flush"
  flush_request.valid
==>
var h: page_t;
begin
  h := flush_request.head;
  FrameStateEntry(h);
  frame_state[h].refcount := frame_state[h].refcount - 1;
  CheckRelease(h);
  undefine flush_request;
  flush_request.valid := false;
end;

-- Walkers

ruleset q: port_t do
  rule "walker data"
    walker[q].busy & !walker[q].broken
    & walker[q].read < Readable(q) & walker[q].read <= walker[q].linked
  ==>
  var p: page_t;
  begin
    alias w: walker[q] do
      p := w.page[w.read];
      assert owner[p] = w.frame "walker reads a page its frame does not own";
      assert data[p].frame = w.frame & data[p].cell = w.read "walker reads the wrong cell";
      w.read := w.read + 1;
    end;
    FreeBehind(q);
  end;

  rule "walker link"
    walker[q].busy & !walker[q].broken
    & walker[q].linked + 1 < Readable(q)
    & !link[walker[q].page[walker[q].linked]].pending
  ==>
  var p: page_t;
  begin
    alias w: walker[q] do
      p := w.page[w.linked];
      assert owner[p] = w.frame "walker reads a link of a page its frame does not own";
      if link[p].bad then
        w.broken := true;
        w.aborted := true;
      else
        w.page[w.linked + 1] := link[p].next;
        w.linked := w.linked + 1;
      end;
    end;
    FreeBehind(q);
  end;

  rule "walker finish"
    walker[q].busy & walker[q].lone != LONE_WAIT & !Freeable(q)
    & (walker[q].broken | (!walker[q].bound & walker[q].read = walker[q].cells))
    & !finish_request[q].valid
  ==>
  begin
    alias w: walker[q] do
      if w.shared then
        finish_request[q].valid := true;
        finish_request[q].head := w.head;
      else
        FreePage(w.head, w.frame);
      end;
    end;
    undefine walker[q];
    walker[q].busy := false;
  end;
endruleset;

-- Reclaim

ruleset c: chain_t do
  rule "reclaim take"
    !chain[c].busy & release_count > 0
  ==>
  begin
    alias r: chain[c] do
      r.busy := true;
      r.head := release_fifo[0].head;
      r.cells := release_fifo[0].cells;
      r.stopped := release_fifo[0].head_only | release_fifo[0].cells <= 1;
      r.pos := 0;
      r.cur := r.head;
      if owner[r.head] = NO_FRAME then
        error "release of a free head page";
      end;
      r.frame := owner[r.head];
    end;

    for i: 0..RELEASE_DEPTH-1 do
      if i + 1 < release_count then
        release_fifo[i] := release_fifo[i + 1];
      end;
    end;
    release_count := release_count - 1;
    undefine release_fifo[release_count];
  end;

  rule "reclaim read"
    chain[c].busy & !chain[c].stopped & chain[c].pos + 1 < chain[c].cells
    & !link[chain[c].cur].pending
  ==>
  var p: page_t;
  begin
    alias r: chain[c] do
      p := r.cur;
      assert owner[p] = r.frame "reclaim reads a link of a page its frame does not own";
      if link[p].bad then
        r.stopped := true;
      else
        r.cur := link[p].next;
        r.pos := r.pos + 1;
        if p != r.head then
          FreePage(p, r.frame);
        end;
      end;
    end;
  end;

  rule "reclaim last"
    chain[c].busy & !chain[c].stopped & chain[c].pos + 1 = chain[c].cells
  ==>
  begin
    alias r: chain[c] do
      if r.pos > 0 then
        FreePage(r.cur, r.frame);
      end;
      r.stopped := true;
    end;
  end;

  rule "reclaim head"
    chain[c].busy & chain[c].stopped
  ==>
  begin
    FreePage(chain[c].head, chain[c].frame);
    undefine chain[c];
    chain[c].busy := false;
  end;
endruleset;

-- Leak sweep

function TrafficDone(): boolean;
begin
  return forall f: frame_t do
           frame[f].released | (frame[f].ended & frame[f].placed = 0)
         end;
end;

-- One sweep runs under traffic, and more once every frame is done while
-- pages that a broken chain left behind are still allocated.
rule "sweep start"
  sweep = SWEEP_IDLE
  & (sweeps_left > 0
     | (TrafficDone() & exists p: page_t do owner[p] != NO_FRAME end))
==>
begin
  if sweeps_left > 0 then sweeps_left := sweeps_left - 1; end;
  sweep_old := epoch;
  epoch := 1 - epoch;
  sweep := SWEEP_WAIT;
end;

rule "sweep scan start"
  sweep = SWEEP_WAIT & in_epoch[sweep_old] = 0
==>
begin
  sweep := SWEEP_SCAN;
end;

-- Scan in one step. Under the sweep no one but the sweep touches a page of
-- the old epoch, so the scan order against other rules does not matter.
rule "sweep scan"
  sweep = SWEEP_SCAN
==>
begin
  for p: page_t do
    -- scan only below the bump pointer, above it the page state is stale
    if IndexOf(p) < bump[BankOf(p)] then
      if page_state[p].allocated & page_state[p].epoch = sweep_old then
        FreeLeak(p);
      end;
    end;
  end;
  sweep := SWEEP_IDLE;
  undefine sweep_old;
end;

-- Start right after a core reset, memories hold no defined value

startstate
begin
  undefine page_state;
  undefine link;
  undefine data;
  undefine frame_state;
  undefine descriptor;

  for b: bank_t do bump[b] := 0; end;
  for p: page_t do
    held[p] := false;
    owner[p] := NO_FRAME;
  end;

  for f: frame_t do
    undefine frame[f];
    frame[f].placed := 0;
    frame[f].committed := 0;
    frame[f].ended := false;
    frame[f].cut := false;
    frame[f].handed := false;
    frame[f].initialized := false;
    for q: port_t do frame[f].enqueued[q] := false; end;
    frame[f].writer_end := END_NONE;
    frame[f].flushed := 0;
    frame[f].released := false;
  end;
  epoch := 0;
  for e: epoch_t do in_epoch[e] := 0; end;

  undefine enqueue_fifo;
  enqueue_fifo.count := 0;
  enqueue_busy := false;
  undefine enqueue_frame;
  undefine enqueue_next;
  for q: port_t do
    undefine queue[q];
    queue[q].count := 0;
    flushing[q] := false;
  end;

  undefine init_request;
  init_request.valid := false;
  undefine flush_request;
  flush_request.valid := false;
  for q: port_t do
    undefine grant_request[q];
    grant_request[q].valid := false;
    undefine finish_request[q];
    finish_request[q].valid := false;
    undefine end_request[q];
    end_request[q].valid := false;
    undefine walker[q];
    walker[q].busy := false;
  end;

  undefine release_fifo;
  release_count := 0;
  for c: chain_t do
    undefine chain[c];
    chain[c].busy := false;
  end;

  sweep := SWEEP_IDLE;
  undefine sweep_old;

  aborts_left := ABORTS;
  flushes_left := FLUSHES;
  link_errors_left := LINK_ERRORS;
  sweeps_left := SWEEPS;
end;

-- Properties

invariant "held pages are free"
  forall p: page_t do held[p] -> owner[p] = NO_FRAME end;

invariant "live pages are allocated"
  forall p: page_t do
    owner[p] != NO_FRAME -> page_state[p].allocated
  end;

function Counted(e: epoch_t): fifo_count_t;
var n: fifo_count_t;
begin
  n := 0;
  for f: frame_t do
    if frame[f].placed > 0 & !frame[f].released & frame[f].epoch = e then
      n := n + 1;
    end;
  end;
  return n;
end;

invariant "frames counted in their epoch"
  forall e: epoch_t do in_epoch[e] = Counted(e) end;

-- The state graph has no cycle besides this rule, so a state from which no
-- rule leads on is a deadlock, and the checker reports it as such.
rule "done"
  TrafficDone() & (forall p: page_t do owner[p] = NO_FRAME end)
==>
begin
end;
