-- Frame-state and free-list pipelines

const
  -- 1 checks the frame-state pipeline, 2 the free-list pipeline of one bank
  PART: 1;

  -- frame-state pipeline
  HEADS: 2;
  PORTS: 2;
  RELEASE_DEPTH: 2;

  -- free-list pipeline
  PAGES_PER_BANK: 4;
  CACHE_DEPTH: 2;
  PUSH_DEPTH: 1;
  LISTS: 2;
  POP_ERRORS: 1;

type
  head_t: 0..HEADS-1;
  port_t: 0..PORTS-1;
  refcount_t: 0..PORTS+1;

  op_kind_t: enum {OP_INIT, OP_GRANT, OP_FINISH, OP_WRITER_END, OP_FLUSH};
  phase_t: enum {HEAD_FREE, HEAD_INIT, HEAD_LIVE};
  writer_t: enum {WRITER_NONE, WRITER_ACTIVE, WRITER_ENDING, WRITER_DONE};
  walk_t: enum {WALK_IDLE, WALK_GRANT, WALK_LONE, WALK_READ, WALK_FINISH};
  frame_kind_t: enum {KIND_MULTICAST, KIND_CUT_THROUGH, KIND_CUT_THROUGH_MULTICAST};

  frame_state_t: record
    refcount: refcount_t;
    writing: boolean;
    aborted: boolean;
    lone: boolean;
  end;

  op_t: record
    valid: boolean;
    kind: op_kind_t;
    head: head_t;
    port: port_t;
    refcount: refcount_t;
    writing: boolean;
    aborted: boolean;
    read_data: frame_state_t;
    forward: boolean;
    expect: frame_state_t;
    expect_release: boolean;
  end;

  request_t: record
    valid: boolean;
    kind: op_kind_t;
    head: head_t;
    port: port_t;
    refcount: refcount_t;
    writing: boolean;
    aborted: boolean;
  end;

  release_t: record
    head: head_t;
    head_only: boolean;
  end;

  head_env_t: record
    phase: phase_t;
    queued: array [port_t] of boolean;
    writer: writer_t;
  end;

  walker_t: record
    state: walk_t;
    head: head_t;
  end;

  index_t: 0..PAGES_PER_BANK-1;
  link_t: 0..PAGES_PER_BANK;
  list_t: 0..LISTS-1;
  where_t: enum {IN_BUMP, IN_CACHE, IN_LIST, IN_POP, IN_PUSH, ALLOCATED, LOST};

  pop_t: record
    busy: boolean;
    page: index_t;
    next: link_t;
    age: 0..1;
  end;

  access_t: enum {ACCESS_NONE, ACCESS_BUMP, ACCESS_POP, ACCESS_PUSH, ACCESS_SCAN};

const
  NULL_LINK: PAGES_PER_BANK;
  NO_PAGE: PAGES_PER_BANK;

var
  -- frame-state pipeline: table, stages, outputs
  frame_state: array [head_t] of frame_state_t;
  stage0: op_t;
  stage1: op_t;
  written: frame_state_t;
  lone_out: record valid: boolean; port: port_t; lone: boolean; end;
  release_fifo: array [0..RELEASE_DEPTH-1] of release_t;
  release_count: 0..RELEASE_DEPTH;

  -- frame-state requesters and the reference state
  enqueue_request: request_t;
  grant_request: request_t;
  end_request: request_t;
  finish_request: array [port_t] of request_t;
  reference: array [head_t] of frame_state_t;
  head_env: array [head_t] of head_env_t;
  walker: array [port_t] of walker_t;

  -- free-list pipeline: tables, stages, ghost location of every page
  bump: 0..PAGES_PER_BANK;
  cache: array [0..CACHE_DEPTH-1] of index_t;
  cache_count: 0..CACHE_DEPTH;
  list_head: array [list_t] of link_t;
  pop: array [list_t] of pop_t;
  push_fifo: array [0..PUSH_DEPTH-1] of index_t;
  push_count: 0..PUSH_DEPTH;
  link: array [index_t] of link_t;
  allocated: array [index_t] of boolean;
  available: boolean;
  rebuilding: boolean;
  scan: 0..PAGES_PER_BANK;
  where: array [index_t] of where_t;
  pop_errors_left: 0..POP_ERRORS;

-------------------------------------------------------------------------------
-- Frame-state pipeline
-------------------------------------------------------------------------------

function MayRelease(kind: op_kind_t): boolean;
begin
  return kind = OP_FINISH | kind = OP_WRITER_END | kind = OP_FLUSH;
end;

-- Apply one request to a frame state, as a serial machine would
procedure Apply(var state: frame_state_t; r: request_t; var release: boolean);
begin
  release := false;
  switch r.kind
  case OP_INIT:
    state.refcount := r.refcount;
    state.writing := r.writing;
    state.aborted := false;
    state.lone := false;
  case OP_GRANT:
    assert state.refcount > 0 "grant of a released frame";
    state.lone := state.refcount - (state.writing ? 1 : 0) = 1;
  case OP_FINISH, OP_FLUSH:
    assert state.refcount > 0 "reference count underflow";
    state.refcount := state.refcount - 1;
    release := state.refcount = 0;
  case OP_WRITER_END:
    assert state.refcount > 0 & state.writing "writer end without a writer";
    state.refcount := state.refcount - 1;
    state.writing := false;
    state.aborted := state.aborted | r.aborted;
    release := state.refcount = 0;
  end;
end;

function ReleasesInFlight(): 0..2;
var n: 0..2;
begin
  n := 0;
  if stage0.valid & MayRelease(stage0.kind) then n := n + 1; end;
  if stage1.valid & MayRelease(stage1.kind) then n := n + 1; end;
  return n;
end;

-- A request that can release is taken only while the release FIFO has room
-- for it and for every such request ahead of it, so the modify stage never
-- has to stall.
function Acceptable(r: request_t): boolean;
begin
  return r.valid
         & (!MayRelease(r.kind) | release_count + ReleasesInFlight() < RELEASE_DEPTH);
end;

procedure Accept(r: request_t);
var release: boolean;
begin
  -- run the reference machine in acceptance order
  if r.kind != OP_INIT then
    assert !isundefined(reference[r.head].refcount) "request for an uninitialized frame";
  end;
  Apply(reference[r.head], r, release);

  stage0.valid := true;
  stage0.kind := r.kind;
  stage0.head := r.head;
  stage0.port := r.port;
  stage0.refcount := r.refcount;
  stage0.writing := r.writing;
  stage0.aborted := r.aborted;
  undefine stage0.read_data;
  undefine stage0.forward;
  stage0.expect := reference[r.head];
  stage0.expect_release := release;

  -- tell the requester
  switch r.kind
  case OP_INIT:
    head_env[r.head].phase := HEAD_LIVE;
  case OP_GRANT:
    walker[r.port].state := WALK_LONE;
  case OP_FINISH:
    undefine walker[r.port];
    walker[r.port].state := WALK_IDLE;
  case OP_WRITER_END:
    head_env[r.head].writer := WRITER_DONE;
  end;
end;

procedure ClearStage(var s: op_t);
begin
  undefine s;
  s.valid := false;
end;

procedure ClearRequest(var r: request_t);
begin
  undefine r;
  r.valid := false;
end;

-- Modify stage: take the read data or the forwarded write, update, write back
procedure Modify();
var current: frame_state_t;
    updated: frame_state_t;
    release: boolean;
    r: request_t;
begin
  alias s: stage1 do
    if s.forward then
      current := written;
    else
      current := s.read_data;
    end;
    if s.kind != OP_INIT then
      assert !isundefined(current.refcount) "modify stage reads an uninitialized entry";
    end;

    updated := current;
    r.valid := true;
    r.kind := s.kind;
    r.head := s.head;
    r.port := s.port;
    r.refcount := s.refcount;
    r.writing := s.writing;
    r.aborted := s.aborted;
    Apply(updated, r, release);

    assert updated = s.expect "frame state differs from the serial result";
    assert release = s.expect_release "release differs from the serial result";

    frame_state[s.head] := updated;
    written := updated;

    if release then
      assert release_count < RELEASE_DEPTH "release output overflow";
      release_fifo[release_count].head := s.head;
      release_fifo[release_count].head_only := updated.lone;
      release_count := release_count + 1;
    end;

    -- register the lone answer
    if s.kind = OP_GRANT then
      lone_out.valid := true;
      lone_out.port := s.port;
      lone_out.lone := updated.lone;
    end;
  end;
end;

procedure FrameStateClock(select: 0..5; release_ready: boolean);
var next0: op_t;
    next1: op_t;
begin
  -- deliver last cycle's lone answer
  if lone_out.valid then
    if walker[lone_out.port].state != WALK_LONE then
      error "lone answer for a walker that does not wait for it";
    end;
    walker[lone_out.port].state := WALK_READ;
    undefine lone_out;
    lone_out.valid := false;
  end;

  -- reclaim takes a release and frees the head
  if release_ready & release_count > 0 then
    alias h: release_fifo[0].head do
      if head_env[h].phase != HEAD_LIVE
         | head_env[h].writer = WRITER_ACTIVE | head_env[h].writer = WRITER_ENDING
         | (exists p: port_t do head_env[h].queued[p] end)
         | (exists p: port_t do walker[p].state != WALK_IDLE & walker[p].head = h end) then
        error "release of a frame that still has a reference";
      end;
      assert release_fifo[0].head_only = reference[h].lone "release with a wrong head-only flag";
      undefine head_env[h];
      head_env[h].phase := HEAD_FREE;
      undefine reference[h];
      undefine frame_state[h];
    end;
    release_fifo[0] := release_fifo[1];
    undefine release_fifo[RELEASE_DEPTH - 1];
    release_count := release_count - 1;
  end;

  -- read stage: the memory returns the value before this cycle's write
  next1 := stage0;
  if stage0.valid then
    next1.read_data := frame_state[stage0.head];
    next1.forward := stage1.valid & stage1.head = stage0.head;
  end;

  if stage1.valid then
    Modify();
  end;

  stage1 := next1;
  ClearStage(stage0);

  -- accept at most one request
  switch select
  case 1:
    if Acceptable(enqueue_request) then
      Accept(enqueue_request);
      ClearRequest(enqueue_request);
    end;
  case 2:
    if Acceptable(grant_request) then
      Accept(grant_request);
      ClearRequest(grant_request);
    end;
  case 3:
    if Acceptable(end_request) then
      Accept(end_request);
      ClearRequest(end_request);
    end;
  case 4, 5:
    if Acceptable(finish_request[select - 4]) then
      Accept(finish_request[select - 4]);
      ClearRequest(finish_request[select - 4]);
    end;
  end;
end;

-- One cycle: the arbiter takes one waiting request or none, and reclaim may
-- take a release.
ruleset select: 0..5; release_ready: boolean do
  rule "frame-state clock"
    PART = 1
    & (select = 0
       | (select = 1 & Acceptable(enqueue_request))
       | (select = 2 & Acceptable(grant_request))
       | (select = 3 & Acceptable(end_request))
       | (select >= 4 & Acceptable(finish_request[select - 4])))
    & (!release_ready | release_count > 0)
  ==>
  begin
    FrameStateClock(select, release_ready);
  end;
endruleset;

-- Requesters, each holding its request until accepted

ruleset h: head_t; kind: frame_kind_t do
  rule "enqueue frame"
    PART = 1 & head_env[h].phase = HEAD_FREE & !enqueue_request.valid
  ==>
  begin
    enqueue_request.valid := true;
    enqueue_request.kind := OP_INIT;
    enqueue_request.head := h;
    enqueue_request.port := 0;
    enqueue_request.aborted := false;
    head_env[h].phase := HEAD_INIT;
    switch kind
    case KIND_MULTICAST:
      enqueue_request.refcount := 2;
      enqueue_request.writing := false;
      head_env[h].queued[0] := true;
      head_env[h].queued[1] := true;
      head_env[h].writer := WRITER_NONE;
    case KIND_CUT_THROUGH:
      enqueue_request.refcount := 2;
      enqueue_request.writing := true;
      head_env[h].queued[0] := true;
      head_env[h].queued[1] := false;
      head_env[h].writer := WRITER_ACTIVE;
    case KIND_CUT_THROUGH_MULTICAST:
      enqueue_request.refcount := 3;
      enqueue_request.writing := true;
      head_env[h].queued[0] := true;
      head_env[h].queued[1] := true;
      head_env[h].writer := WRITER_ACTIVE;
    end;
  end;
endruleset;

ruleset h: head_t; p: port_t do
  rule "grant copy"
    PART = 1 & head_env[h].phase = HEAD_LIVE & head_env[h].queued[p]
    & walker[p].state = WALK_IDLE & !grant_request.valid
  ==>
  begin
    head_env[h].queued[p] := false;
    walker[p].state := WALK_GRANT;
    walker[p].head := h;
    grant_request.valid := true;
    grant_request.kind := OP_GRANT;
    grant_request.head := h;
    grant_request.port := p;
    grant_request.refcount := 0;
    grant_request.writing := false;
    grant_request.aborted := false;
  end;

  rule "flush copy"
    PART = 1 & head_env[h].phase = HEAD_LIVE & head_env[h].queued[p]
    & !enqueue_request.valid
  ==>
  begin
    head_env[h].queued[p] := false;
    enqueue_request.valid := true;
    enqueue_request.kind := OP_FLUSH;
    enqueue_request.head := h;
    enqueue_request.port := p;
    enqueue_request.refcount := 0;
    enqueue_request.writing := false;
    enqueue_request.aborted := false;
  end;
endruleset;

ruleset h: head_t; aborted: boolean do
  rule "writer end"
    PART = 1 & head_env[h].phase = HEAD_LIVE
    & head_env[h].writer = WRITER_ACTIVE & !end_request.valid
  ==>
  begin
    head_env[h].writer := WRITER_ENDING;
    end_request.valid := true;
    end_request.kind := OP_WRITER_END;
    end_request.head := h;
    end_request.port := 0;
    end_request.refcount := 0;
    end_request.writing := false;
    end_request.aborted := aborted;
  end;
endruleset;

ruleset p: port_t do
  rule "walker finish"
    PART = 1 & walker[p].state = WALK_READ & !finish_request[p].valid
  ==>
  begin
    walker[p].state := WALK_FINISH;
    finish_request[p].valid := true;
    finish_request[p].kind := OP_FINISH;
    finish_request[p].head := walker[p].head;
    finish_request[p].port := p;
    finish_request[p].refcount := 0;
    finish_request[p].writing := false;
    finish_request[p].aborted := false;
  end;
endruleset;

-------------------------------------------------------------------------------
-- Free-list pipeline of one bank
-------------------------------------------------------------------------------

function PopsInFlight(): 0..LISTS;
var n: 0..LISTS;
begin
  n := 0;
  for l: list_t do
    if pop[l].busy then n := n + 1; end;
  end;
  return n;
end;

-- A refill takes cache room for every pop in flight
function RefillRoom(): boolean;
begin
  return cache_count + PopsInFlight() < CACHE_DEPTH;
end;

procedure CachePut(page: index_t);
begin
  assert cache_count < CACHE_DEPTH "cache overflow";
  cache[cache_count] := page;
  cache_count := cache_count + 1;
  where[page] := IN_CACHE;
end;

procedure CacheTake(var page: index_t);
begin
  page := cache[0];
  for i: 0..CACHE_DEPTH-1 do
    if i + 1 < cache_count then
      cache[i] := cache[i + 1];
    end;
  end;
  cache_count := cache_count - 1;
  undefine cache[cache_count];
end;

procedure PushFifoPut(page: index_t);
begin
  assert push_count < PUSH_DEPTH "push FIFO overflow";
  push_fifo[push_count] := page;
  push_count := push_count + 1;
  where[page] := IN_PUSH;
end;

procedure PushFifoTake(var page: index_t);
begin
  page := push_fifo[0];
  for i: 0..PUSH_DEPTH-1 do
    if i + 1 < push_count then
      push_fifo[i] := push_fifo[i + 1];
    end;
  end;
  push_count := push_count - 1;
  undefine push_fifo[push_count];
end;

procedure PushOnList(l: list_t; page: index_t);
begin
  assert where[page] != IN_LIST & where[page] != IN_CACHE & where[page] != IN_POP
    "page pushed while it is already free in the bank";
  link[page] := list_head[l];
  list_head[l] := page;
  where[page] := IN_LIST;
end;

-- Mark the pages behind a cut as lost, the scan has to find them
procedure LoseChain(start: link_t);
var at: link_t;
    steps: 0..PAGES_PER_BANK;
begin
  at := start;
  steps := 0;
  while at != NULL_LINK & steps < PAGES_PER_BANK do
    if where[at] = IN_LIST then
      where[at] := LOST;
    end;
    at := link[at];
    steps := steps + 1;
  end;
end;

procedure StartRebuild();
var page: index_t;
begin
  available := false;
  rebuilding := true;
  scan := 0;

  -- drop both lists and squash their pops, every page on them is found again
  for k: list_t do
    if pop[k].busy then
      LoseChain(pop[k].next);
      where[pop[k].page] := LOST;
      undefine pop[k];
      pop[k].busy := false;
    else
      LoseChain(list_head[k]);
    end;
    list_head[k] := NULL_LINK;
  end;

  -- empty the cache and drop the frees waiting for a push
  while cache_count > 0 do
    CacheTake(page);
    where[page] := LOST;
  end;
  while push_count > 0 do
    PushFifoTake(page);
    where[page] := LOST;
  end;
end;

function PopArriving(): boolean;
begin
  return exists k: list_t do pop[k].busy & pop[k].age = 0 end;
end;

function AccessAllowed(access: access_t; l: list_t): boolean;
begin
  switch access
  case ACCESS_NONE:
    return l = 0;
  case ACCESS_BUMP:
    return l = 0 & !rebuilding & bump < PAGES_PER_BANK & RefillRoom();
  case ACCESS_POP:
    return !rebuilding & bump = PAGES_PER_BANK & list_head[l] != NULL_LINK
           & !pop[l].busy & RefillRoom();
  case ACCESS_PUSH:
    -- a pop in flight would overwrite the head with the old next pointer
    return push_count > 0 & !pop[l].busy;
  case ACCESS_SCAN:
    return rebuilding;
  end;
end;

procedure BankClock(allocate: boolean; free: link_t; access: access_t; l: list_t; corrupt: boolean);
var page: index_t;
    state_before: array [index_t] of boolean;
    scan_before: 0..PAGES_PER_BANK;
begin
  -- the scan reads the page state as it was at the start of the cycle
  for i: index_t do
    if i < bump then
      state_before[i] := allocated[i];
    else
      undefine state_before[i];
    end;
  end;
  if rebuilding then
    scan_before := scan;
  else
    undefine scan_before;
  end;

  -- allocation takes the cache head as it was at the start of the cycle
  if allocate then
    CacheTake(page);
    assert !allocated[page] "double allocation";
    allocated[page] := true;
    where[page] := ALLOCATED;
  end;

  -- pop responses, two cycles after the read was taken
  for k: list_t do
    if pop[k].busy & pop[k].age = 0 then
      if corrupt then
        pop_errors_left := pop_errors_left - 1;
        StartRebuild();
      else
        list_head[k] := pop[k].next;
        CachePut(pop[k].page);
        undefine pop[k];
        pop[k].busy := false;
      end;
    end;
  end;

  -- free, to the cache when it has room and to a list otherwise
  if free != NO_PAGE then
    assert allocated[free] "double free";
    allocated[free] := false;
    if rebuilding then
      -- the scan reads the state before this write, so its own index counts as passed
      if !isundefined(scan_before)
         & (free < scan_before | (access = ACCESS_SCAN & free = scan_before)) then
        PushFifoPut(free);
      else
        where[free] := LOST;
      end;
    elsif cache_count + PopsInFlight()
          + ((access = ACCESS_BUMP | access = ACCESS_POP) ? 1 : 0) < CACHE_DEPTH then
      CachePut(free);
    else
      PushFifoPut(free);
    end;
  end;

  -- one access to the link bank
  switch access
  case ACCESS_NONE:
  case ACCESS_BUMP:
    link[bump] := NULL_LINK;
    allocated[bump] := false;
    if rebuilding then
      -- a cut in this cycle, the scan finds the page
      where[bump] := LOST;
    else
      CachePut(bump);
    end;
    bump := bump + 1;
  case ACCESS_POP:
    -- a cut in this cycle squashes the pop
    if rebuilding then return; end;
    page := list_head[l];
    pop[l].busy := true;
    pop[l].page := page;
    pop[l].next := link[page];
    pop[l].age := 1;
    where[page] := IN_POP;
  case ACCESS_PUSH:
    if push_count > 0 then
      PushFifoTake(page);
      PushOnList(l, page);
    end;
  case ACCESS_SCAN:
    if scan_before < bump then
      if !state_before[scan_before] then
        PushOnList(l, scan_before);
      end;
      scan := scan_before + 1;
    else
      rebuilding := false;
      available := true;
      undefine scan;
      for i: index_t do
        assert where[i] != LOST "page lost by the rebuild";
      end;
    end;
  end;

  -- age the pops in flight
  for k: list_t do
    if pop[k].busy & pop[k].age = 1 & !(access = ACCESS_POP & k = l) then
      pop[k].age := 0;
    end;
  end;
end;

-- One cycle of the bank: an allocation or none, a free or none, one link
-- access if the link arbiter grants it, and an uncorrectable pop response.
ruleset allocate: boolean; free: link_t; access: access_t; l: list_t; corrupt: boolean do
  rule "bank clock"
    PART = 2
    & (!allocate | (available & cache_count > 0))
    & (free = NO_PAGE | (free < bump & allocated[free]))
    & (free = NO_PAGE | push_count < PUSH_DEPTH)
    & AccessAllowed(access, l)
    & (!corrupt | (pop_errors_left > 0 & PopArriving()))
  ==>
  begin
    BankClock(allocate, free, access, l, corrupt);
  end;
endruleset;

-------------------------------------------------------------------------------
-- Start after a core reset, tables undefined
-------------------------------------------------------------------------------

startstate
begin
  undefine frame_state;
  ClearStage(stage0);
  ClearStage(stage1);
  undefine written;
  undefine lone_out;
  lone_out.valid := false;
  undefine release_fifo;
  release_count := 0;
  ClearRequest(enqueue_request);
  ClearRequest(grant_request);
  ClearRequest(end_request);
  for p: port_t do
    ClearRequest(finish_request[p]);
    undefine walker[p];
    walker[p].state := WALK_IDLE;
  end;
  undefine reference;
  for h: head_t do
    undefine head_env[h];
    head_env[h].phase := HEAD_FREE;
  end;

  undefine bump;
  undefine cache;
  undefine cache_count;
  undefine list_head;
  undefine pop;
  undefine push_fifo;
  undefine push_count;
  undefine link;
  undefine allocated;
  undefine available;
  undefine rebuilding;
  undefine scan;
  undefine where;
  undefine pop_errors_left;
  if PART = 2 then
    bump := 0;
    cache_count := 0;
    for l: list_t do
      list_head[l] := NULL_LINK;
      pop[l].busy := false;
    end;
    push_count := 0;
    available := true;
    rebuilding := false;
    for i: index_t do where[i] := IN_BUMP; end;
    pop_errors_left := POP_ERRORS;
  end;
end;

-------------------------------------------------------------------------------
-- Properties
-------------------------------------------------------------------------------

-- From every state the frame-state pipeline can drain with every frame released
liveness "frame-state pipeline drains"
  PART != 1
  | ((forall h: head_t do head_env[h].phase = HEAD_FREE end)
     & !stage0.valid & !stage1.valid & release_count = 0);

function ListOk(l: list_t): boolean;
var at: link_t;
    steps: 0..PAGES_PER_BANK;
begin
  at := list_head[l];
  steps := 0;
  while at != NULL_LINK do
    if steps = PAGES_PER_BANK then return false; end;
    if where[at] != IN_LIST & !(where[at] = IN_POP & steps = 0 & pop[l].busy) then
      return false;
    end;
    at := link[at];
    steps := steps + 1;
  end;
  return true;
end;

function OnList(page: index_t): boolean;
var at: link_t;
    steps: 0..PAGES_PER_BANK;
begin
  for l: list_t do
    at := list_head[l];
    steps := 0;
    while at != NULL_LINK & steps < PAGES_PER_BANK do
      if at = page then return true; end;
      at := link[at];
      steps := steps + 1;
    end;
    if pop[l].busy then
      at := pop[l].next;
      steps := 0;
      while at != NULL_LINK & steps < PAGES_PER_BANK do
        if at = page then return true; end;
        at := link[at];
        steps := steps + 1;
      end;
    end;
  end;
  return false;
end;

function Appearances(page: index_t): 0..LISTS * PAGES_PER_BANK;
var at: link_t;
    steps: 0..PAGES_PER_BANK;
    n: 0..LISTS * PAGES_PER_BANK;
begin
  n := 0;
  for l: list_t do
    at := list_head[l];
    steps := 0;
    while at != NULL_LINK & steps < PAGES_PER_BANK do
      if at = page then n := n + 1; end;
      at := link[at];
      steps := steps + 1;
    end;
  end;
  return n;
end;

invariant "no page twice on the lists"
  PART != 2 | forall i: index_t do Appearances(i) <= 1 end;

invariant "lists hold only listed pages"
  PART != 2 | forall l: list_t do ListOk(l) end;

invariant "every listed page is on a list"
  PART != 2 | forall i: index_t do where[i] = IN_LIST -> OnList(i) end;

invariant "bump region"
  PART != 2 | forall i: index_t do (i >= bump) = (where[i] = IN_BUMP) end;

invariant "page state matches the owner"
  PART != 2 | forall i: index_t do i < bump -> (allocated[i] = (where[i] = ALLOCATED)) end;

invariant "cache holds cached pages"
  PART != 2
  | (forall i: 0..CACHE_DEPTH-1 do i < cache_count -> where[cache[i]] = IN_CACHE end)
    & (forall i: index_t do
         where[i] = IN_CACHE -> exists k: 0..CACHE_DEPTH-1 do k < cache_count & cache[k] = i end
       end);

-- From every state the bank can return to the allocation set with a page to give
liveness "bank can allocate"
  PART != 2
  | (available & (cache_count > 0 | forall i: index_t do where[i] = ALLOCATED end));
