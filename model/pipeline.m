-- Frame-state and free-list pipelines

const
  -- 1 checks the frame-state pipeline, 2 the free-list pipeline of one bank
  PART: 1;

  -- frame-state pipeline
  HEADS: 2;
  PORTS: 2;
  HEADS_PER_WORD: 2;
  COUNT_BITS: 2;
  FRAMES: 0;
  PAIR_KINDS: 0;
  ANY_START: 1;
  FIXED_START: 0;

  -- free-list pipeline
  PAGES_PER_BANK: 4;
  CACHE_DEPTH: 2;
  PUSH_DEPTH: 1;
  LISTS: 2;
  POP_ERRORS: 1;

  COUNT_RANGE: 1 << COUNT_BITS;
  WORDS: (HEADS + HEADS_PER_WORD - 1) / HEADS_PER_WORD;
  START_CODES: 1 << (COUNT_BITS * HEADS * 3);

  -- table copies, one for each reading port
  PORT_WRITER: 0;
  PORT_READERS: 1;
  PORT_GRANT: 2;

type
  head_t: 0..HEADS-1;
  port_t: 0..PORTS-1;
  word_t: 0..WORDS-1;
  slot_t: 0..HEADS_PER_WORD-1;
  count_t: 0..COUNT_RANGE-1;
  copies_t: 0..PORTS;
  frame_tag_t: 0..1;
  writer_pick_t: 0..2;
  readers_pick_t: 0..PORTS+2;

  op_kind_t: enum {OP_INIT, OP_WRITER_END, OP_FINISH, OP_FLUSH, OP_DROP, OP_GRANT};
  phase_t: enum {HEAD_FREE, HEAD_INIT, HEAD_LIVE};
  table_port_t: 0..2;
  copy_state_t: enum {COPY_NONE, COPY_PENDING, COPY_GRANTED, COPY_ENDING};
  writer_t: enum {WRITER_NONE, WRITER_ACTIVE, WRITER_ENDING, WRITER_DONE};
  walk_t: enum {WALK_IDLE, WALK_GRANT, WALK_READ};
  frame_kind_t: enum {KIND_MULTICAST, KIND_CUT_THROUGH, KIND_CUT_THROUGH_MULTICAST};

  writer_entry_t: record
    target: count_t;
    writing: boolean;
  end;

  -- frame is ghost state, the tag of the frame whose update wrote the entry
  readers_entry_t: record
    ended: count_t;
    lone: boolean;
    frame: frame_tag_t;
  end;

  writer_word_t: array [slot_t] of writer_entry_t;
  readers_word_t: array [slot_t] of readers_entry_t;

  writer_write_t: record
    valid: boolean;
    word: word_t;
    data: writer_word_t;
  end;

  readers_write_t: record
    valid: boolean;
    word: word_t;
    data: readers_word_t;
  end;

  -- near and far are the forwarding flags of each part, set in the read
  -- stage. A readers' operation ends the copies of the ports in ends.
  op_t: record
    valid: boolean;
    kind: op_kind_t;
    head: head_t;
    port: port_t;
    ends: array [port_t] of boolean;
    copies: copies_t;
    writing: boolean;
    lone: boolean;
    cut: boolean;
    near_writer: boolean;
    far_writer: boolean;
    near_readers: boolean;
    far_readers: boolean;
  end;

  stages_t: array [1..2] of op_t;

  reference_t: record
    left: copies_t;
    writing: boolean;
    lone: boolean;
  end;

  head_env_t: record
    phase: phase_t;
    copy: array [port_t] of copy_state_t;
    writer: writer_t;
    cut_through: boolean;
    pages_freed: boolean;
  end;

  walker_t: record
    state: walk_t;
    head: head_t;
    lone: boolean;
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
  -- frame-state pipeline: both parts, the stages of the three ports, the
  -- write register (decision of d-1) and the word written at the last edge
  -- (decision of d-2) of each part. The copies of W always agree, because
  -- they start undefined and every write goes to all of them. R has a copy
  -- for each port and a flag for each word written since reset.
  writer_table: array [word_t] of writer_word_t;
  readers_table: array [table_port_t] of array [word_t] of readers_word_t;
  readers_written: array [word_t] of boolean;
  writer_stage: stages_t;
  readers_stage: stages_t;
  grant_stage: stages_t;
  writer_write: writer_write_t;
  writer_last: writer_write_t;
  readers_write: readers_write_t;
  readers_last: readers_write_t;

  -- frame-state requesters, ghost state and the serial reference
  init_request: op_t;
  end_request: op_t;
  writer_turn: boolean;
  grant_request: op_t;
  drop_request: op_t;
  flush_request: op_t;
  finish_request: array [port_t] of op_t;
  head_env: array [head_t] of head_env_t;
  frame_tag: array [head_t] of frame_tag_t;
  frames_left: 0..FRAMES;
  walker: array [port_t] of walker_t;
  reference: array [head_t] of reference_t;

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

function WordOf(h: head_t): word_t;
begin
  return h / HEADS_PER_WORD;
end;

function SlotOf(h: head_t): slot_t;
begin
  return h % HEADS_PER_WORD;
end;

function Left(target: count_t; ended: count_t): count_t;
begin
  return (target + COUNT_RANGE - ended) % COUNT_RANGE;
end;

function Ends(s: op_t): copies_t;
var n: copies_t;
begin
  n := 0;
  for p: port_t do
    if s.ends[p] then
      n := n + 1;
    end;
  end;
  return n;
end;

procedure ClearOp(var s: op_t);
begin
  undefine s;
  s.valid := false;
end;

-- Set the forwarding flags in the read stage. A decision of this cycle will
-- be in the write register when the operation decides, and a word written in
-- this cycle meets the read and will be in the last-written register.
procedure ReadStage(var s: op_t);
begin
  if s.valid then
    s.near_writer := writer_stage[2].valid & WordOf(writer_stage[2].head) = WordOf(s.head);
    s.far_writer := writer_write.valid & writer_write.word = WordOf(s.head);
    s.near_readers := readers_stage[2].valid & WordOf(readers_stage[2].head) = WordOf(s.head);
    s.far_readers := readers_write.valid & readers_write.word = WordOf(s.head);
  end;
end;

-- Word of W as a decision sees it. The read data is undefined when the read
-- met a write of the same word, one cycle before the decision.
function WriterView(w: word_t; near: boolean; far: boolean): writer_word_t;
var data: writer_word_t;
begin
  if near then
    return writer_write.data;
  end;
  if far then
    return writer_last.data;
  end;
  if writer_last.valid & writer_last.word = w then
    undefine data;
  else
    data := writer_table[w];
  end;
  return data;
end;

-- Word of R as a decision of a port sees it. The copies power up with
-- different contents, so a word not written since reset reads as zeros.
function ReadersView(port: table_port_t; w: word_t; near: boolean; far: boolean): readers_word_t;
var data: readers_word_t;
begin
  if near then
    return readers_write.data;
  end;
  if far then
    return readers_last.data;
  end;
  if readers_last.valid & readers_last.word = w then
    undefine data;
  elsif readers_written[w] then
    data := readers_table[port][w];
  else
    for k: slot_t do
      data[k].ended := 0;
      data[k].lone := false;
      data[k].frame := 0;
    end;
  end;
  return data;
end;

-- Decide a finish, flush or drop
procedure ReadersDecide(var write: readers_write_t; var entry: readers_entry_t;
                        var left: count_t; var writing: boolean; var release: boolean);
var writer_data: writer_word_t;
    readers_data: readers_word_t;
begin
  alias s: readers_stage[2] do
    writer_data := WriterView(WordOf(s.head), s.near_writer, s.far_writer);
    readers_data := ReadersView(PORT_READERS, WordOf(s.head), s.near_readers, s.far_readers);
    alias w: writer_data[SlotOf(s.head)]; r: readers_data[SlotOf(s.head)] do
      if isundefined(w.target) | isundefined(w.writing) | isundefined(r.ended) then
        error "readers' decision uses an undefined entry";
      end;
      assert Left(w.target, r.ended) >= Ends(s) "reference count underflow";

      r.ended := (r.ended + Ends(s)) % COUNT_RANGE;
      r.lone := s.lone;
      r.frame := frame_tag[s.head];
      entry := r;
      left := Left(w.target, r.ended);
      writing := w.writing;
      release := !w.writing & w.target = r.ended;
    end;

    write.valid := true;
    write.word := WordOf(s.head);
    write.data := readers_data;
  end;
end;

-- Decide an init or a writer end. The readers' decision of the same cycle
-- for the same head is the one same-cycle bypass.
procedure WriterDecide(readers_entry: readers_entry_t; var write: writer_write_t;
                       var left: count_t; var writing: boolean;
                       var release: boolean; var head_only: boolean);
var writer_data: writer_word_t;
    readers_data: readers_word_t;
    now: readers_entry_t;
begin
  alias s: writer_stage[2] do
    writer_data := WriterView(WordOf(s.head), s.near_writer, s.far_writer);
    readers_data := ReadersView(PORT_WRITER, WordOf(s.head), s.near_readers, s.far_readers);
    now := readers_data[SlotOf(s.head)];
    if readers_stage[2].valid & readers_stage[2].head = s.head then
      now := readers_entry;
    end;
    if isundefined(now.ended) then
      error "writer decision uses an undefined entry";
    end;

    alias w: writer_data[SlotOf(s.head)] do
      release := false;
      if s.kind = OP_INIT then
        assert s.copies != 0 "init without copies";
        w.target := (now.ended + s.copies) % COUNT_RANGE;
        w.writing := s.writing;
      else
        if isundefined(w.target) | isundefined(w.writing) then
          error "writer decision uses an undefined entry";
        end;
        assert w.writing "writer end without a writer";
        w.writing := false;
        release := w.target = now.ended;
        if release then
          -- the lone flag must come from a readers' update of this frame
          if isundefined(now.lone) | now.frame != frame_tag[s.head] then
            error "writer end takes the lone flag of another frame";
          end;
          head_only := now.lone;
        end;
      end;
      left := Left(w.target, now.ended);
      writing := w.writing;
    end;

    write.valid := true;
    write.word := WordOf(s.head);
    write.data := writer_data;
  end;
end;

-- Decide a grant, which writes nothing
procedure GrantDecide(var left: count_t; var lone: boolean);
var writer_data: writer_word_t;
    readers_data: readers_word_t;
begin
  alias s: grant_stage[2] do
    writer_data := WriterView(WordOf(s.head), s.near_writer, s.far_writer);
    readers_data := ReadersView(PORT_GRANT, WordOf(s.head), s.near_readers, s.far_readers);
    alias w: writer_data[SlotOf(s.head)]; r: readers_data[SlotOf(s.head)] do
      if isundefined(w.target) | isundefined(r.ended) then
        error "grant decision uses an undefined entry";
      end;
      left := Left(w.target, r.ended);
      lone := left = 1 & !s.cut;
    end;
  end;
end;

-- Check a release against the serial reference and free the head
procedure Release(h: head_t; head_only: boolean);
begin
  alias env: head_env[h]; ref: reference[h] do
    if env.phase != HEAD_LIVE then
      error "second release of a frame";
    end;
    if ref.left != 0 | ref.writing then
      error "release while a reference remains";
    end;
    if exists p: port_t do
         (grant_stage[1].valid & grant_stage[1].head = h)
         | (readers_stage[1].valid & readers_stage[1].head = h)
         | (writer_stage[1].valid & writer_stage[1].head = h)
         | (finish_request[p].valid & finish_request[p].head = h)
       end
       | (grant_request.valid & grant_request.head = h)
       | (drop_request.valid & drop_request.head = h)
       | (flush_request.valid & flush_request.head = h)
       | (end_request.valid & end_request.head = h) then
      error "release while an operation of the frame is in flight";
    end;
    assert head_only = ref.lone "release with a wrong head-only flag";
    assert head_only = env.pages_freed "release frees other pages than the lone walker left";

    -- reclaim takes the frame at once, the tables keep their values
    undefine env;
    env.phase := HEAD_FREE;
    undefine ref;
  end;
end;

-- Apply a finish, flush or drop to the serial reference and compare
procedure ReadersCheck(entry: readers_entry_t; left: count_t; writing: boolean; release: boolean);
begin
  alias s: readers_stage[2]; ref: reference[s.head]; env: head_env[s.head] do
    if env.phase != HEAD_LIVE | isundefined(ref.left) then
      error "readers' update decided before the init of its frame";
    end;
    assert ref.left >= Ends(s) "copy ended twice";
    ref.left := ref.left - Ends(s);
    ref.lone := entry.lone;
    for p: port_t do
      if s.ends[p] then
        env.copy[p] := COPY_NONE;
      end;
    end;

    if release & (ref.left != 0 | ref.writing) then
      error "release while a reference remains";
    end;
    if !release & ref.left = 0 & !ref.writing then
      error "frame left without a release";
    end;
    assert left = ref.left & writing = ref.writing "frame state differs from the serial result";
    if release then
      Release(s.head, entry.lone);
    end;
  end;
end;

-- Apply an init or writer end to the serial reference and compare
procedure WriterCheck(left: count_t; writing: boolean; release: boolean; head_only: boolean);
begin
  alias s: writer_stage[2]; ref: reference[s.head]; env: head_env[s.head] do
    if env.phase != HEAD_LIVE then
      error "writer decision for a released frame";
    end;
    if s.kind = OP_INIT then
      ref.left := s.copies;
      ref.writing := s.writing;
      undefine ref.lone;
    else
      assert ref.writing "writer end without a writer";
      ref.writing := false;
      env.writer := WRITER_DONE;
    end;

    if release & ref.left != 0 then
      error "release while a reference remains";
    end;
    if !release & ref.left = 0 & !ref.writing then
      error "frame left without a release";
    end;
    assert left = ref.left & writing = ref.writing "frame state differs from the serial result";
    if release then
      Release(s.head, head_only);
    end;
  end;
end;

-- Compare a grant with the serial reference and answer the walker. Only the
-- readers' decision of the same cycle may be missing from the grant's view.
procedure GrantCheck(left: count_t; lone: boolean; same_cycle: boolean);
begin
  alias s: grant_stage[2]; ref: reference[s.head]; env: head_env[s.head] do
    if env.phase != HEAD_LIVE | isundefined(ref.left) then
      error "grant of a frame whose init has not decided";
    end;
    if !(left = ref.left | (same_cycle & left = ref.left + 1)) then
      error "grant sees another frame state than the serial one";
    end;
    if lone & ref.left != 1 then
      error "lone answer while another copy remains";
    end;

    if walker[s.port].state != WALK_GRANT | walker[s.port].head != s.head then
      error "lone answer for a walker that does not wait for it";
    end;
    walker[s.port].state := WALK_READ;
    walker[s.port].lone := lone;

    -- a lone walker frees every page behind it but the head
    if lone then
      assert !env.pages_freed "two lone walkers on one frame";
      env.pages_freed := true;
    end;
  end;
end;

function DropReady(): boolean;
begin
  return drop_request.valid & head_env[drop_request.head].phase = HEAD_LIVE;
end;

function ReadersReady(pick: readers_pick_t): boolean;
begin
  if pick = 1 then
    return DropReady();
  elsif pick = 2 then
    return flush_request.valid;
  elsif pick >= 3 then
    return finish_request[pick - 3].valid;
  end;
  return !exists k: readers_pick_t do k != 0 & ReadersReady(k) end;
end;

function ReadersHead(pick: readers_pick_t): head_t;
begin
  if pick = 1 then
    return drop_request.head;
  elsif pick = 2 then
    return flush_request.head;
  end;
  return finish_request[pick - 3].head;
end;

-- Another request of the picked one's head waits with it
function CombineReady(pick: readers_pick_t): boolean;
begin
  return pick != 0
         & exists k: readers_pick_t do
             k != 0 & k != pick & ReadersReady(k) & ReadersHead(k) = ReadersHead(pick)
           end;
end;

function WriterReady(pick: writer_pick_t): boolean;
begin
  switch pick
  case 0:
    return !init_request.valid & !end_request.valid;
  case 1:
    return init_request.valid & (!end_request.valid | !writer_turn);
  case 2:
    return end_request.valid & (!init_request.valid | writer_turn);
  end;
end;

-- Take a readers' request into the select stage, or into the operation
-- already there
procedure TakeReaders(pick: readers_pick_t);
var r: op_t;
begin
  if pick = 1 then
    r := drop_request;
    ClearOp(drop_request);
  elsif pick = 2 then
    r := flush_request;
    ClearOp(flush_request);
  elsif pick >= 3 then
    r := finish_request[pick - 3];
    ClearOp(finish_request[pick - 3]);
    undefine walker[pick - 3];
    walker[pick - 3].state := WALK_IDLE;
  else
    return;
  end;

  alias s: readers_stage[1] do
    if s.valid then
      s.ends[r.port] := true;
      s.lone := s.lone | r.lone;
    else
      s := r;
    end;
  end;
end;

procedure FrameStateClock(writer_pick: writer_pick_t; readers_pick: readers_pick_t; combine: boolean);
var readers_next: readers_write_t;
    writer_next: writer_write_t;
    readers_entry: readers_entry_t;
    readers_left: count_t;
    readers_writing: boolean;
    readers_release: boolean;
    writer_left: count_t;
    writer_writing: boolean;
    writer_release: boolean;
    head_only: boolean;
    grant_left: count_t;
    lone: boolean;
    same_cycle: boolean;
    taken: array [readers_pick_t] of boolean;
begin
  -- choose the readers' requests before anything changes
  for k: readers_pick_t do
    taken[k] := k = readers_pick & k != 0;
    if combine & k != 0 & k != readers_pick & ReadersReady(k) then
      taken[k] := ReadersHead(k) = ReadersHead(readers_pick);
    end;
  end;

  -- read stage
  ReadStage(writer_stage[1]);
  ReadStage(readers_stage[1]);
  ReadStage(grant_stage[1]);

  -- decide stage of the three ports, all from the state before this edge
  undefine readers_next;
  readers_next.valid := false;
  undefine writer_next;
  writer_next.valid := false;
  undefine readers_entry;
  if readers_stage[2].valid then
    ReadersDecide(readers_next, readers_entry, readers_left, readers_writing, readers_release);
  end;
  if writer_stage[2].valid then
    WriterDecide(readers_entry, writer_next, writer_left, writer_writing, writer_release, head_only);
  end;
  if grant_stage[2].valid then
    GrantDecide(grant_left, lone);
  end;

  -- serial reference in the order readers, writer, grant
  if readers_stage[2].valid then
    ReadersCheck(readers_entry, readers_left, readers_writing, readers_release);
  end;
  if writer_stage[2].valid then
    WriterCheck(writer_left, writer_writing, writer_release, head_only);
  end;
  if grant_stage[2].valid then
    same_cycle := readers_stage[2].valid & readers_stage[2].head = grant_stage[2].head;
    GrantCheck(grant_left, lone, same_cycle);
  end;

  -- write stage, every copy of a part takes the write
  if writer_write.valid then
    writer_table[writer_write.word] := writer_write.data;
  end;
  if readers_write.valid then
    for k: table_port_t do
      readers_table[k][readers_write.word] := readers_write.data;
    end;
    readers_written[readers_write.word] := true;
  end;
  writer_last := writer_write;
  writer_write := writer_next;
  readers_last := readers_write;
  readers_write := readers_next;

  -- advance the stages
  writer_stage[2] := writer_stage[1];
  readers_stage[2] := readers_stage[1];
  grant_stage[2] := grant_stage[1];
  ClearOp(writer_stage[1]);
  ClearOp(readers_stage[1]);
  ClearOp(grant_stage[1]);

  -- select stage of the readers' port, with the other requests of the head
  for k: readers_pick_t do
    if taken[k] then
      TakeReaders(k);
    end;
  end;

  -- select stage of the writer port, which alternates when both wait
  switch writer_pick
  case 1:
    writer_stage[1] := init_request;
    head_env[init_request.head].phase := HEAD_LIVE;
    ClearOp(init_request);
    writer_turn := true;
  case 2:
    writer_stage[1] := end_request;
    ClearOp(end_request);
    writer_turn := false;
  end;

  -- the grant port never waits
  if grant_request.valid then
    grant_stage[1] := grant_request;
    ClearOp(grant_request);
  end;
end;

-- One cycle. The writer and readers' ports take a waiting operation whenever
-- there is one, the readers' port in any order. A hold at the source, a
-- direct release of an unshared frame or the round robin serving another
-- requester only delays a request, and the requesters raise theirs at any
-- time. The readers' port may take every other waiting request of the same
-- head into the operation it picks, or take the one.
ruleset writer_pick: writer_pick_t; readers_pick: readers_pick_t; combine: boolean do
  rule "frame-state clock"
    PART = 1 & WriterReady(writer_pick) & ReadersReady(readers_pick)
    & (!combine | CombineReady(readers_pick))
  ==>
  begin
    FrameStateClock(writer_pick, readers_pick, combine);
  end;
endruleset;

-- Requesters, each holding its request until it is taken

ruleset h: head_t; kind: frame_kind_t; p: port_t do
  rule "enqueue frame"
    PART = 1 & head_env[h].phase = HEAD_FREE & !init_request.valid
    & (kind = KIND_CUT_THROUGH | p = 0)
    & (FRAMES = 0 | frames_left > 0)
    & (PAIR_KINDS = 0 | (h = 0 & kind = KIND_MULTICAST) | (h = 1 & kind = KIND_CUT_THROUGH))
  ==>
  begin
    if FRAMES != 0 then
      frames_left := frames_left - 1;
    end;
    frame_tag[h] := 1 - frame_tag[h];
    head_env[h].phase := HEAD_INIT;
    head_env[h].pages_freed := false;
    head_env[h].cut_through := kind != KIND_MULTICAST;
    for q: port_t do
      if kind = KIND_CUT_THROUGH & q != p then
        head_env[h].copy[q] := COPY_NONE;
      else
        head_env[h].copy[q] := COPY_PENDING;
      end;
    end;
    head_env[h].writer := (kind = KIND_MULTICAST) ? WRITER_NONE : WRITER_ACTIVE;

    init_request.valid := true;
    init_request.kind := OP_INIT;
    init_request.head := h;
    init_request.copies := (kind = KIND_CUT_THROUGH) ? 1 : PORTS;
    init_request.writing := kind != KIND_MULTICAST;
  end;
endruleset;

ruleset h: head_t; p: port_t do
  -- the enqueue raises a drop at once, the readers' port holds it until
  -- the cycle after the init was taken
  rule "drop copy"
    PART = 1 & head_env[h].phase != HEAD_FREE & head_env[h].copy[p] = COPY_PENDING
    & !drop_request.valid
  ==>
  begin
    head_env[h].copy[p] := COPY_ENDING;
    drop_request.valid := true;
    drop_request.kind := OP_DROP;
    drop_request.head := h;
    drop_request.port := p;
    drop_request.lone := false;
    for q: port_t do
      drop_request.ends[q] := q = p;
    end;
  end;

  rule "flush copy"
    PART = 1 & head_env[h].phase = HEAD_LIVE & head_env[h].copy[p] = COPY_PENDING
    & !flush_request.valid
  ==>
  begin
    head_env[h].copy[p] := COPY_ENDING;
    flush_request.valid := true;
    flush_request.kind := OP_FLUSH;
    flush_request.head := h;
    flush_request.port := p;
    flush_request.lone := false;
    for q: port_t do
      flush_request.ends[q] := q = p;
    end;
  end;
endruleset;

-- A cut copy was refused by admission and is never lone
ruleset h: head_t; p: port_t; cut: boolean do
  rule "grant copy"
    PART = 1 & head_env[h].phase = HEAD_LIVE & head_env[h].copy[p] = COPY_PENDING
    & walker[p].state = WALK_IDLE & !grant_request.valid
    & (!cut | head_env[h].cut_through)
  ==>
  begin
    head_env[h].copy[p] := COPY_GRANTED;
    walker[p].state := WALK_GRANT;
    walker[p].head := h;
    grant_request.valid := true;
    grant_request.kind := OP_GRANT;
    grant_request.head := h;
    grant_request.port := p;
    grant_request.cut := cut;
  end;
endruleset;

ruleset h: head_t do
  rule "writer end"
    PART = 1 & head_env[h].phase = HEAD_LIVE & head_env[h].writer = WRITER_ACTIVE
    & !end_request.valid
  ==>
  begin
    head_env[h].writer := WRITER_ENDING;
    end_request.valid := true;
    end_request.kind := OP_WRITER_END;
    end_request.head := h;
  end;
endruleset;

ruleset p: port_t do
  rule "walker finish"
    PART = 1 & walker[p].state = WALK_READ & !finish_request[p].valid
  ==>
  begin
    finish_request[p].valid := true;
    finish_request[p].kind := OP_FINISH;
    finish_request[p].head := walker[p].head;
    finish_request[p].port := p;
    finish_request[p].lone := walker[p].lone;
    for q: port_t do
      finish_request[p].ends[q] := q = p;
    end;
    head_env[walker[p].head].copy[p] := COPY_ENDING;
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
-- Start after a core reset. W is undefined, and each copy of R holds any
-- value, which the start code picks.
-------------------------------------------------------------------------------

ruleset start: 0..START_CODES-1 do
  startstate
  var code: 0..START_CODES-1;
  begin
    undefine writer_table;
    undefine readers_table;
    undefine readers_written;
    if PART = 1 then
      code := (ANY_START = 1) ? start : FIXED_START;
      for k: table_port_t do
        for h: head_t do
          alias r: readers_table[k][WordOf(h)][SlotOf(h)] do
            r.ended := code % COUNT_RANGE;
            code := code / COUNT_RANGE;
            r.lone := true;
            r.frame := 0;
          end;
        end;
      end;
      for w: word_t do
        readers_written[w] := false;
      end;
    end;
    for k: 1..2 do
      ClearOp(writer_stage[k]);
      ClearOp(readers_stage[k]);
      ClearOp(grant_stage[k]);
    end;
    undefine writer_write;
    writer_write.valid := false;
    undefine writer_last;
    writer_last.valid := false;
    undefine readers_write;
    readers_write.valid := false;
    undefine readers_last;
    readers_last.valid := false;

    ClearOp(init_request);
    ClearOp(end_request);
    writer_turn := false;
    ClearOp(grant_request);
    ClearOp(drop_request);
    ClearOp(flush_request);
    for p: port_t do
      ClearOp(finish_request[p]);
      undefine walker[p];
      walker[p].state := WALK_IDLE;
    end;
    undefine reference;
    for h: head_t do
      undefine head_env[h];
      head_env[h].phase := HEAD_FREE;
      frame_tag[h] := 0;
    end;
    frames_left := FRAMES;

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
endruleset;

-------------------------------------------------------------------------------
-- Properties
-------------------------------------------------------------------------------

-- From every state the frame-state pipeline can drain with every frame released
liveness "frame-state pipeline drains"
  PART != 1
  | ((forall h: head_t do head_env[h].phase = HEAD_FREE end)
     & (forall k: 1..2 do
          !writer_stage[k].valid & !readers_stage[k].valid & !grant_stage[k].valid
        end));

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
