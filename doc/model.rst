Protocol models
===============

Two Murphi models check how pages and frames change hands between the
allocator, the writer, the queue copies, the walkers, flushes, reclaim and the
leak sweep. The message model (``model/ownership.m``) follows whole frames
through every unit, one message at a time, at the smallest size at which
requests collide. The pipeline model (``model/pipeline.m``) follows the three
ports of the frame state and the free-list pipeline of one bank cycle by
cycle. Both start right after a core reset, with every memory undefined, so a
read of a value that nothing wrote stops the check with an error. The one
exception is the readers' part of the frame state, whose copies start with
any contents.

Running the models
------------------

You run every model with ``make model`` from the top folder, which runs
``make -C model``. The deliberate bugs are not part of it, and you run them
with ``make -C model mutants``. Neither is run by ``.ci/run``. The models are
checked by Debian's ``rumur``, which you install with ``apt-get install
rumur``, and the generated C is compiled with ``cc -O2 -mcx16``. Generated
files, binaries and logs are placed in ``build/model/``, one set per run.

================  ==============================================================
Target            What it runs
================  ==============================================================
``all``           Every run of both models, the default
``ownership``     The six runs of the message model
``pipeline``      The two frame-state runs and the free-list run
``mutants``       The deliberate bugs described below, each of which must fail
``<run name>``    One run, for example ``ownership_link_sweep``
================  ==============================================================

A run passes only when the verifier ends with ``No error found`` and its
log gives the states explored and the rules fired. An error trace, a compile
error, a log without those counts or a run that reaches the time limit fails
it, and the make stops. ``THREADS`` sets the verifier threads (2 by default)
and ``TIME_LIMIT`` the limit per run in seconds (300 by default). Each run
prints its states, rules fired and wall-clock time, and
``build/model/<run>.log`` holds the full output, with the error trace when
there is one. A deliberate bug counts as caught only when the verifier
stops with an error trace, and a time-out fails it too.

Each run is the model file with some constants set in a copy. Idle records
(walkers, reclaim chains, requests, stages, queue entries) are undefined with
Murphi's ``undefine``, so states that differ only in stale fields are not told
apart.

Message model
-------------

The message model has 2 ports, one queue per egress port, 2 banks of 2 pages
and three frames of two cells each. Every unit is a set of rules that takes
one message at a time, and rules of different units interleave in any order.

=======  ======  ===============  ========  =====================================
Frame    Port    Kind             Queues    Role
=======  ======  ===============  ========  =====================================
F0       0       Store-and-fwd    0 and 1   Multicast, shared frame state
F1       1       Store-and-fwd    0         Unicast, freed by its walker alone
F2       1       Cut-through      0         Follows F1 from the same port
=======  ======  ===============  ========  =====================================

The model holds the page state (allocated, epoch), the link entries with a
pending flag for a queued chain write and a flag for an uncorrectable entry,
the frame state and the frame's length at the head page, per-bank bump pointers,
the enqueue FIFO, the queues, the requests to the frame-state pipeline, the
walkers, the release FIFO with two reclaim chains, and the sweep. Ghost state
records the owner of every page and the frame and cell that each page holds.

The frame-state pipeline serves one request at a time, taken from any waiting
requester in any order (enqueue init, grant, walker finish, writer end and
flush). A chain write retires at any time after it is issued, in any order, and
a link read waits while a write to its entry is pending. A lone walker frees a
page as soon as it holds the page's data and next pointer, which is the
earliest moment the rules allow and so the most exposed to page reuse.

The stimulus is budgeted per run: one bad cell that aborts the cut-through
frame, one flush of queue 0, one uncorrectable link entry, and one leak sweep
under traffic. A cell that finds no free page in any bank may be refused,
which discards a store-and-forward frame to reclaim and aborts a cut-through
frame. Once every frame is done, further sweeps run while any page is still
allocated, so the pages behind a broken chain are always recovered.

A cut-through writer whose every copy has been flushed stops storing the
frame and ends it, with the cells placed so far as its length and the abort
flag set. The writer learns of the flush a few cycles late, so the model lets
it place further cells between the flush and the stop. Ghost state counts the
flushed copies of each cut-through frame. The frame is then released by the
writer end like an aborted frame, and reclaim frees the pages it stored.

The sweep under traffic may start in any state, which includes the start that
``SWEEP_AUTO`` makes after a walker or reclaim stops on an uncorrectable link.

=====================================  ========================================================
Property                               How it is checked
=====================================  ========================================================
No page free and live at once          Every free names the frame it frees for, which must own
                                       the page. A held page must have no owner, and a live page
                                       must be allocated in the page state.
No double allocation or free           The page state must be free at allocation and allocated
                                       at free. The sweep may free only pages of released frames.
Head page freed last                   No page of a frame is freed after its head page.
Data                                   A walker checks that each page it reads holds the cell it
                                       expects of its frame, and that it still owns the page
                                       whose link it reads.
Per-queue order                        Frames of one ingress port enter a queue in arrival order.
                                       Queues and walkers are FIFOs, so delivery keeps it.
Epoch counts                           The per-epoch frame count equals the frames started in
                                       that epoch whose head page is not yet free.
Unexpected messages                    A frame-state request for an entry that holds no live
                                       frame, a lone answer for a walker that does not wait for
                                       one, and a release of a free head page are errors.
Freedom from deadlock                  The verifier reports any state with no enabled rule. The
                                       only rule enabled in the end state is ``done``, which
                                       requires every frame released and every page free.
=====================================  ========================================================

The state graph has no cycle other than the ``done`` rule. Every other rule
advances a frame, consumes a request or a budget, or frees a leaked page, and
the sweeps after traffic stop once every page is free. Any path therefore ends
in the end state or in a stuck state, which the verifier reports.

What the message model leaves out
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

* Admission accounts and charges. A refusal stands for the shared pool being
  full and happens only when no page is free, so the model says nothing about
  when charges are returned.
* Bank choice. An allocation takes a held page before the bump region, lowest
  bank first. The free lists, the cache and their hazards are in the pipeline
  model.
* Cycle timing inside the frame-state pipeline and the free port. Both are
  atomic per request here and are covered by the pipeline model, apart from
  the free port arbitration.
* The sweep's wait for the free pipeline to empty, because frees are atomic.
  The sweep's scan is one step. Under a sweep nothing but the sweep touches a
  page of the old epoch, so the order of the scan against other rules does
  not change the outcome.
* The scrubber, bank power (drain, shutdown, wake), light sleep, scheduling
  classes, descriptor fields other than the length, and statistics.
* A reset in mid-traffic. The model starts once from a reset with every memory
  undefined.
* A bad cell on a store-and-forward frame, and a flush of queue 1. The first
  ends the frame as a refusal does, and the second meets only F0's copy, which
  queue 0 also holds.
* A cut-through copy dropped for lack of a copy entry, because the model's
  queues never run out of entries. For the writer such a drop is the same
  event as a flush of the copy, which the model has.

The full stimulus set does not finish within the five-minute limit (the
uncorrectable link on any frame together with a sweep under traffic alone
passed 7.5 million states at 300 s), so the model runs six times with
different budgets. The sweep under traffic runs once with the uncorrectable
link on each of the three frames. The combinations not checked are an abort
or flush together with an uncorrectable link on F0 or F1 (the run on F0
passed, with 5,832,042 states in 242 s, too close to the limit to keep), and
a sweep under traffic together with an abort or flush.

Pipeline model
--------------

The pipeline model has two parts, chosen by the constant ``PART``, because the
two pipelines share no state and a joint run would only multiply their
states. In both, one rule is one clock cycle, and its parameters are the
inputs of that cycle.

Frame-state pipeline
~~~~~~~~~~~~~~~~~~~~

The frame state of a shared frame is split into two parts, both indexed by
the head page. The writer's part W holds the target count and the writing
flag, and only the writer port writes it, with an init or a writer end. The
readers' part R holds a wrapping count of ended copies and the lone flag, and
only the readers' port writes it, with a finish, a flush or a drop. The grant
port reads both parts and writes nothing. The copies that still reference a
frame are the target less the ended count, modulo ``2^COUNT_BITS``, and the
writer's reference is the writing flag. An init takes the ended count that R
holds as its base, so no decision depends on what an earlier frame or the
power-up left in R.

Each of the three ports takes at most one operation a cycle through the same
stages, which the model follows one rule per cycle:

=========  ===================================================================
Stage      What the model does
=========  ===================================================================
Select     The writer port takes a waiting init or writer end, and alternates
           when both wait. The readers' port takes any waiting drop, flush or
           walker finish, and may take with it every other waiting readers'
           request of the same head. The grant port takes its request at once.
Read       The operation sets a near and a far flag for each part: near when
           the port that writes the part decides on the same word in this
           cycle, far when the word in that part's write register is the same.
Decide     The operation takes the word from the write register (near), from
           the register of the word written at the last edge (far) or from its
           own port's copy of the part. The writer port also takes the readers'
           port's decision of the same cycle for the same head. The decided
           word is registered, and a release is given here.
Write      The registered word is written into every copy of its part.
=========  ===================================================================

The tables are one-read, one-write memories of words, each word holding
``HEADS_PER_WORD`` entries. A read in the cycle of a write to its word
returns undefined data, so a decision sees the tables as written by the
decisions up to three cycles before it, and the two later ones only through
forwarding. The W copies start undefined and take every write together, so
one table stands for all three. R has a copy for each port, each starting
with any contents, and a flag for each word that is set by the word's first
write since reset. A port reads a word whose flag is clear as zeros (CE-8).

Frames are multicast store-and-forward frames (two copies), unicast
cut-through frames (one copy on either port, and the writer) and multicast
cut-through frames (two copies and the writer). Each copy is dropped at the
enqueue, flushed, or granted and then finished by its walker. The grant of a
cut-through copy may carry the cut flag, which makes the copy never lone. The
enqueue raises a drop together with the init, and the readers' port takes it
no earlier than the cycle after the init was taken. Grants, flushes and the
writer end are raised only after the init was taken, and a walker finishes
only after its lone answer. A head is used again as soon as its frame is
released, with both parts as that frame left them.

Both ports take a waiting operation whenever there is one. A hold at the
source, a direct release of an unshared frame or the round robin serving
another requester only delays a request, and the requesters of the model
raise theirs at any time, which gives the same delays.

An operation of the readers' port that takes several requests of one head
ends all their copies at once. It adds their number to the ended count, its
lone flag is the OR of theirs, and it underflows when fewer copies are left.
Because the model may take one request or combine them in every cycle, the
runs cover both a readers' port that takes one request a cycle and one that
combines the waiting requests of a head. A frame has at most 2 copies in the
model, so at most two readers' requests of one head wait at once, and one or
all of them is every choice there is. This includes a port that leaves the
flush or a cutting finish out of the combined operation. A run that let the
port take any set of the waiting requests of the head gave the same 446,944
states in 264 s, and its two-head run did not finish within the time
limit, so the model keeps the choice of one or all.

The counters are 2 bits wide, the smallest width at which ``left`` does not
wrap with 2 ports (``$clog2(PORTS + 2)``). The deliberate bug
``narrow_count`` runs them one bit narrower.

=====================================  ========================================================
Property                               How it is checked
=====================================  ========================================================
Same result as a serial machine        A serial reference holds the copies left, the writer's
                                       reference and the lone flag of the last ended copy. It
                                       applies each operation when it decides, the readers'
                                       port before the writer port in one cycle. Every init,
                                       writer end, finish, flush and drop must leave the same
                                       copies left and writing flag.
Release exactly once                   A decision must release exactly when the reference has
                                       no copy and no writer left. A second release, a release
                                       with a reference left or with a request or operation of
                                       the frame still in flight, and a frame left without a
                                       release are errors.
Head-only flag                         The release's flag must equal the reference's lone flag
                                       and whether a lone walker freed the frame's other pages,
                                       which ghost state records.
Lone answer                            The ``left`` that the grant sees must equal the
                                       reference's, or exceed it by one when the readers' port
                                       decided on the same head in the same cycle. A lone
                                       answer while another copy remains is an error.
Undefined reads                        A decision that uses an entry of W never written, or a
                                       read that met a write, is an error. A writer end that
                                       releases must take the lone flag from a readers' update
                                       of the same frame (a ghost frame tag in R).
Underflow                              A readers' decision that finds ``left`` at zero.
Freedom from deadlock                  A liveness property requires that from every state every
                                       head can be free with all stages empty. The stuck check
                                       never fires, because the clock rule is enabled in every
                                       state.
=====================================  ========================================================

The model runs twice, because two heads with the full stimulus do not finish
within the time limit:

=============================  =========  ==================  ===========================  ==================
Run                            Heads      Word                Frames                       R at reset
=============================  =========  ==================  ===========================  ==================
``pipeline_frame_state``       1          One entry           Any kind, any number, the    Any counts in each
                                                              head used again              copy, lone set
``pipeline_frame_state_pair``  2          Both heads          Three in all, multicast      One fixed set of
                                                              store-and-forward on head    counts, different
                                                              0 and unicast cut-through    in each copy
                                                              on head 1, so one head is
                                                              used again while the other
                                                              holds a frame
=============================  =========  ==================  ===========================  ==================

Free-list pipeline
~~~~~~~~~~~~~~~~~~

The run has one bank of 4 pages with a bump pointer, a cache of 2 entries, two
lists threaded through the link bank, a push FIFO of 1 entry and the page
state. In each cycle the write pipeline may pop the cache head, one allocated
page may be freed, and the link bank serves at most one access of the list
port: a bump refill with its null write, a pop read of either list, a push of
either list, or a step of the rebuild scan. The link arbiter may also serve
none. A pop read returns two cycles after it is taken, and one pop response
may be uncorrectable, which cuts the list and starts the rebuild.

Ghost state records where every page is (bump region, cache, list, pop in
flight, push FIFO, allocated, or lost until the scan finds it). Invariants
check that each list holds only listed pages, that every listed page is on a
list, that the cache holds exactly the cached pages, and that the page state
matches the ghost state. Assertions catch a double allocation, a double free,
a push of a page that is already free in the bank, and a page still lost when
the rebuild ends. A liveness property requires that from every state the bank
can return to the allocation set with a page to give, or has every page
allocated.

What the pipeline model leaves out
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

* The release unit, with its mark, the hold of grants, flush removals,
  shared enqueues and writer ends, its depth, and the time from a copy's end
  to the count in ``U``. A release is checked in the cycle of its decision,
  reclaim takes it at once, and the head can be used again from the next
  cycle on. The hold appears only as requests that are raised late.
* The writer-end notice to walkers and the length fix of queued copies. The
  message model covers their ordering.
* Unicast store-and-forward frames and the direct releases of unshared
  frames, which use no table. They appear only as cycles in which the
  readers' port takes none of the model's requests.
* The round robin of the readers' port, the flush's own slot and the fixed
  request priority of the free-list RTL. The models take requests in any
  order, which includes them, so the frame-state model says nothing about
  how long a request waits.
* More than 2 ports. A frame has at most 2 copies, where the large build has
  12 ports and counters of 4 bits.
* On two heads, more than three frames, reset contents other than the one
  fixed set, and frame kinds other than the two listed. Two frames of any
  kind on two heads did not finish within the time limit (5,780,000 states
  at 296 s, with the fixed reset contents). A word of 2 entries stands for
  the 8 of the RTL.
* The access counts of the macros. Each port reads its own copy at most once
  a cycle by construction, and the model counts nothing.
* The pages of a frame. The frees of a lone walker are one ghost flag per
  frame.
* Other users of the link bank, which appear only as cycles in which the list
  port is not served, and the free port arbitration between sources.
* Bank power, the bump reset at wake, and a second uncorrectable pop.

Results
-------

The figures below come from ``make model`` with two verifier threads, run
twice on a machine shared with other jobs on 8 cores. During the first run
the load average rose from 1 to 18, and the run took 14.5 minutes. During
the second it was 18 to 30, and the run took 19.2 minutes. Both passed every
run with the same states. The rules fired are from the second run, because
the first run's targets did not yet print them. The time is that of the
verifier alone, without generation and compilation.

=============================  ===================================  ===========  ============  =========  ==========
Run                            Stimulus or part                     States       Rules fired   Time,      Time,
                                                                                               first run  second run
=============================  ===================================  ===========  ============  =========  ==========
``ownership_abort_flush``      Bad cell on F2, flush of queue 0       2,482,164    10,903,216       48 s        83 s
``ownership_link_sweep``       Uncorrectable link on F0, one sweep    4,814,799    21,483,204       99 s       167 s
                               under traffic
``ownership_link_sweep_f1``    Uncorrectable link on F1, one sweep    4,695,076    19,420,144      103 s       161 s
                               under traffic
``ownership_link_sweep_f2``    Uncorrectable link on F2, one sweep    3,455,623    14,805,213      113 s       136 s
                               under traffic
``ownership_link_any``         Uncorrectable link on any frame        1,404,521     5,473,349       43 s        53 s
``ownership_cut_through``      Bad cell on F2, flush of queue 0,      3,553,793    15,900,416      106 s       149 s
                               uncorrectable link on F2
``pipeline_frame_state``       Frame state, one head used again         446,944       812,040       38 s        57 s
``pipeline_frame_state_pair``  Frame state, two heads in one word     1,206,604     2,764,595      158 s       182 s
``pipeline_free_list``         Free-list pipeline of one bank           102,835       564,173       15 s        13 s
=============================  ===================================  ===========  ============  =========  ==========

The longest run, ``pipeline_frame_state_pair``, used 182 s of its 300 s. No
run was cut down to fit the limit, and every constant is as described above.
With one verifier thread and a load average of 17, ``ownership_link_sweep``
once took 283 s, so ``THREADS`` is 2 by default.

``make -C model mutants`` was run twice with two verifier threads, and both
times it reported every one of the 22 deliberate bugs listed under
Deliberate bugs, each within 14 s of verifier time. With two threads the
error that the verifier finds first can change from run to run.
``no_written_flag`` was reported once as a frame state that differs from the
serial result and once as a reference count underflow, and
``entry_forwarding`` once as a readers' decision that uses an undefined
entry and once as a frame left without a release. The tables under
Deliberate bugs give one report and its shortest case, and a run with two
threads may report another error and a longer case.

Every run passes. The rules below were needed to get there.

Rules the models forced
-----------------------

Each counterexample below was found by a run of the model as the interface
specification then read, and the rule that follows it removed it, except
CE-8, which was first seen in simulation of the RTL and then reproduced by
the model. Each one is written as a case for a directed test.

CE-1, a cut-through frame passes the frame before it
  :Stimulus: Port 1 sends store-and-forward frame A (2 cells) and then
    cut-through frame B (2 cells), both to queue 0. A's second cell is placed
    while the chain write into A's head page is still queued in its link bank,
    and B's head cell is written.
  :Expected: A ahead of B in queue 0.
  :Seen: B enters the enqueue FIFO as soon as its head cell is written, A only
    once its chain write retires, so B is enqueued first.
  :Rule: A frame is handed to the enqueue FIFO only after the previous frame of
    the same ingress port has been handed on or discarded.

CE-2, a writer end reaches an uninitialized frame state
  :Stimulus: As in CE-1, A waits for its chain write, B's head cell is written,
    and B's second cell is bad.
  :Expected: The writer end of B changes the frame state that B's enqueue
    initialized.
  :Seen: The writer end is taken by the frame-state pipeline while B has not
    yet been enqueued, so it reads an entry that holds no frame. The same
    happens without CE-1 whenever the enqueue FIFO holds a backlog.
  :Rule: The writer end of a cut-through frame is sent only after the
    frame-state pipeline has taken the frame's init.

CE-3, a grant overtakes the init of its frame
  :Stimulus: Port 0's multicast frame F0 is complete. The enqueue stage
    requests its init and places the first copy on queue 0, and port 0 is
    granted that copy at once.
  :Expected: The grant sees reference count 2.
  :Seen: The grant request is taken before the init and reads an entry that
    holds no frame.
  :Rule: The copies of a shared frame become visible to the scheduler only after
    the frame-state pipeline has taken the frame's init.

CE-4, a push onto a list whose pop is in flight loses the page
  :Stimulus: With the cache full, page 0 is freed and pushed onto list 0. A pop
    of list 0 is issued, reading page 0's next pointer, and in the same cycle
    page 1 is freed into the push FIFO. In the next cycle page 1 is pushed onto
    list 0.
  :Expected: Page 1 stays on list 0.
  :Seen: Page 1's link points at page 0, which is being popped, and the pop
    response sets the list head to page 0's old next pointer, so page 1 is on no
    list.
  :Rule: A push goes only to a list with no pop in flight. When both lists have
    one, the free waits in the push FIFO.

CE-5, the rebuild scan pushes pages of the list that was not cut
  :Stimulus: A pop of list 0 (page 0) is in flight, page 1 is pushed onto list 1,
    and a pop of list 1 is issued in the cycle in which the list 0 response
    returns uncorrectable.
  :Expected: After the rebuild every free page is on exactly one list.
  :Seen: Only list 0 is cut. The scan pushes page 0 onto list 1 while list 1's
    pop is in flight, and it would push page 1 a second time, since page 1 is
    free in the page state and still on list 1.
  :Rule: A cut drops both lists of the bank and squashes their pops in flight.
    A refill or pop taken in the cycle of the cut is dropped too. The scan finds
    all of these pages again.

CE-6, a free waiting for its push survives the cut
  :Stimulus: Page 0 waits in the push FIFO when a pop response returns
    uncorrectable, and its push is served in the same cycle.
  :Expected: Page 0 on one list after the rebuild.
  :Seen: Page 0 is pushed after the lists were dropped, and the scan then finds
    it free in the page state and pushes it again.
  :Rule: A cut also drops the frees that wait for a push. They are free in the
    page state, so the scan finds them.

CE-7, a free in the cycle the scan reads its index is lost
  :Stimulus: During a rebuild, page 2 is freed in the cycle in which the scan
    reads the page state of index 2.
  :Expected: Page 2 on a list when the rebuild ends.
  :Seen: The page-state read returns the value before the write (allocated), so
    the scan skips page 2. The free sees that the scan has not passed index 2 and
    leaves the page to the scan. Page 2 is on no list.
  :Rule: During a rebuild a free is pushed when its index is below the scan
    index, or equal to it in a cycle in which the scan reads that index.

CE-8, the copies of the readers' part disagree after reset
  :Stimulus: After a core reset, with the R word of head 0 never written, the
    writer port's copy of R holds an ended count of 1 and the readers' port's
    copy 0. A multicast store-and-forward frame of 2 copies is enqueued on
    head 0, its init is taken in cycle 0 and the drop of its first copy in
    cycle 1.
  :Expected: The drop leaves one copy.
  :Seen: The init decides in cycle 2 with base 1 and target 3. The drop
    decides in cycle 3 from the readers' copy, finds 3 copies and leaves 2,
    so the frame is never released. The grant port's copy can disagree the
    same way, and a grant was answered lone for a frame of 2 copies.
  :Rule: The readers' part keeps a flag for each word, cleared by reset and
    set by the word's first write. Every port reads a word whose flag is
    clear as zeros, and forwarded words take precedence. W needs no flag,
    because an entry of W is read only after its frame's init wrote the
    whole word into every copy.

The model at first held one copy of R and could not show CE-8. No other run
of the frame-state model on the design as stated reported an error.

Decisions made for the models
-----------------------------

The interface specification leaves the following open. The models take the choice shown, and
the RTL must take the same one or prove another safe.

* The writer end of a cut-through frame, and the frame end of a
  store-and-forward frame, wait until every placed cell's chain write has
  retired, and the length counts the placed cells. A page placed but not
  counted would otherwise be left to the sweep after an abort.
* A flushed copy of an unshared frame has no frame state. The flush hands it
  to reclaim as a whole frame, with the length from the copy entry.
* A shared walker finishes only after its lone answer. Without the answer it
  cannot free behind itself, and a finish could reach the pipeline before its
  own grant.
* A lone walker that ends on an uncorrectable link still frees the pages whose
  data and next pointer it already holds. Only the rest is left to the sweep.
* A free goes to the cache only when room remains after the pops in flight and
  a refill in the same cycle.
* An allocation takes the cache head as it was at the start of the cycle, so a
  cut in the same cycle does not take back a page already handed out.
* A free in the cycle of a cut is left to the scan, which starts at index 0.
* Refill from the bump region and list pops stop during a rebuild.

Free-list rebuild in the RTL
----------------------------

The free-list part of the pipeline model was compared step by step with the
rebuild as built, in ``ism_alloc_bank``, ``ism_audit``, ``ism_audit_bank``
and ``ism_audit_scan`` and their wiring in ``ism_top``. The RTL follows the
model in these steps:

* A pop read returns two cycles after it is taken (``LINK_READ_LATENCY``).
* A push goes only to a list with no pop in flight, and frees wait in the
  push FIFO while both lists have one (CE-4).
* An uncorrectable pop response drops both lists and the cache, empties the
  push FIFO, and squashes the pops in flight together with a pop taken in the
  same cycle (CE-5, CE-6).
* Refill from the bump region and list pops stop during a rebuild, and the
  bank offers no page until it ends.
* An allocation in the cycle of a cut takes the cache head as it was at the
  start of the cycle, and the scan does not read a word while an allocation
  of its bank is still on its way to the page state.
* A free placed in the cycle of a cut goes to the cache or the push FIFO,
  which the cut empties, so it is left to the scan.

The differences, and what was done about each:

.. list-table::
   :header-rows: 1
   :widths: 22 48 30

   * - Step
     - RTL compared with the model
     - Action
   * - Refill
     - A page from the bump region or a pop goes through an audit check
       before it enters the cache, and the model puts it in the cache at
       once. A cut empties the entry FIFO and ignores the checks in flight,
       and the scan finds those pages.
     - Test: the third cut of ``ce5_pop_in_cut_cycle``.
   * - Free placement
     - A free is counted when it is taken and placed at its audit verdict
       three cycles later. Whether it is pushed during a rebuild is decided
       at its page-state read, one cycle after it is taken. The model places
       a free in its own cycle. A free taken before a cut whose verdict comes
       after it is dropped and left to the scan.
     - Test: ``ce6_push_in_cut_cycle``.
   * - Scan step
     - The scan reads a word of page state (32 pages, half a bank in the
       formal size) through the audit's check read slot and hands its free
       pages to the bank's push FIFO one a cycle. The model scans one index
       per link access and pushes the page at once.
     - None. The order rules below do not depend on the word size.
   * - Free meeting the scan (CE-7)
     - A free is pushed when its word is below the words granted to the
       scan, the word in flight included. A free and the scan never read a
       bank's page state in the same cycle, because the free takes the read
       slot and the scan reads its word a cycle later, where the free's write
       is forwarded. The model's case of both in one cycle becomes that
       deferred read.
     - Test: ``ce7_free_meets_scan``, with frees read from two cycles before
       to three cycles after the scan's read of their word.
   * - Cache and push FIFO
     - The cache holds 8 pages and is refilled only to 4, counting pops in
       flight and pages in their check. A free goes to the cache below 8, or
       with an allocation in the same cycle. The push FIFO holds 4, with a
       slot booked for every free in flight and one kept from the scan. The
       model has a cache of 2 and a push FIFO of 1.
     - None. The sizes do not change the order rules, and the RTL asserts
       the cache and FIFO bounds.
   * - End of the rebuild
     - The rebuild ends when the scan has handed over its last page, which
       may still wait in the push FIFO. The model ends it with every page on
       a list.
     - None. The unit tests check the lists after the FIFO has drained.
   * - Lost pages
     - The bank keeps a count of the pages the cut lost, for the free count,
       and the scan's pushes bring it back. The model keeps them in ghost
       state.
     - The unit tests check that the count returns to zero.
   * - Banks
     - One scanner serves every bank, one bank at a time, lowest pending
       bank first. A bank waiting for it has no lists and gives no page, and
       every free into it is left to the scan. The model has one bank.
     - None. No test cuts two banks at once.

No difference was found that breaks a rule of the model, so nothing was
reported to the designers.

Rebuild cases at the allocator unit
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The unit tests in ``dv/unit/alloc/test_rebuild_cases.py`` run the allocator
and its page audit in the small size with one bank awake, acting as the link
bank, the write pipeline and the walkers. They drive the link port's ready,
the pops that come back uncorrectable, the allocations and the frees cycle by
cycle, and read the bank's and the scan's state. Each asserts that its case
was reached, and after the rebuild it walks both lists through the link
memory and checks that every free page is held exactly once, in a list, the
cache or the push FIFO, that no page was pushed twice during the rebuild, and
that a drain then hands out every page once.

==========================  ===================================================  ======
Test case                   Case reached                                         Result
==========================  ===================================================  ======
``ce5_pop_in_cut_cycle``    Pop of the other list taken in the cycle of the      Pass
                            cut after a push onto it, a pop of the other list
                            in flight at the cut, and a page of the other
                            list in its audit check at the cut
``ce6_push_in_cut_cycle``   Waiting free pushed in the cycle of the cut, found   Pass
                            once by the scan, and a free taken with the cut
                            pop whose verdict is left to the scan
``ce7_free_meets_scan``     Frees read their page state 2 and 1 cycles before,   Pass
                            in, and 1 to 3 cycles after the cycle in which the
                            scan asks for their word. The first three are
                            found by the scan, the others pushed by the free.
==========================  ===================================================  ======

Deliberate bugs
---------------

``make -C model mutants`` checks that the models catch a broken rule. Each
entry below is a deliberate test bug, applied by ``sed`` to a copy of one run
in ``build/model/``, and the target fails unless the verifier reports an
error for every one of them. The models themselves are never changed.

==========================  =========================  ====================================================
Deliberate bug              Run                        Rule it undoes
==========================  =========================  ====================================================
``lone_release_walks``      ``ownership_link_any``     Release of a lone walker's frame frees only the head
``sweep_above_bump``        ``ownership_link_sweep``   The sweep scans below each bump pointer only
``sweep_early``             ``ownership_link_sweep``   The sweep waits for the old epoch's frames
``enqueue_out_of_order``    ``ownership_link_any``     CE-1
``writer_end_before_init``  ``ownership_abort_flush``  CE-2
``grant_before_init``       ``ownership_link_any``     CE-3
``link_before_commit``      ``ownership_abort_flush``  A link entry is read only when ``k > i + 1``
``push_during_pop``         ``pipeline_free_list``     CE-4
``cut_keeps_lists``         ``pipeline_free_list``     CE-5
``cut_keeps_pushes``        ``pipeline_free_list``     CE-6
``free_meets_scan``         ``pipeline_free_list``     CE-7
==========================  =========================  ====================================================

Every deliberate bug is reported within a few seconds, the lone release by
reclaim as a page freed for a frame that does not own it, and the rest as
the property named in the rule they undo.

The deliberate bugs of the frame-state runs are listed below with the
shortest case that the verifier reports. Cycle 0 is the cycle in which the
first init is taken, and an operation taken in cycle c decides in cycle
c + 2. Each case can serve as a directed test of the RTL.

=========================  ============================  ==============================  ====================================================
Deliberate bug             Rule it undoes                Reported as                     Case
=========================  ============================  ==============================  ====================================================
``no_bypass``              The writer port sees the      Frame left without a release    Unicast cut-through frame, init in cycle 0, drop of
                           readers' decision of the                                      its copy and writer end both taken in cycle 1
                           same cycle
``bypass_both_sides``      The readers' port does not    Release while a reference       As for ``no_bypass``, both ports release
                           see the writer port's         remains
                           decision of the same cycle
``no_near_across``         Forwarding of the decision    Readers' decision uses an       Multicast frame, init in cycle 0, drop in cycle 1
                           of d-1 across parts           undefined entry
``no_far_across``          Forwarding of the decision    Readers' decision uses an       Multicast frame, init in cycle 0, drop in cycle 2
                           of d-2 across parts           undefined entry
``no_near_own``            Forwarding of the decision    Writer decision uses an         Unicast cut-through frame, init in cycle 0, writer
                           of d-1 within a part          undefined entry                 end in cycle 1
``init_without_base``      The init takes R's ended      Frame state differs from the    Unicast cut-through frame released by a drop and
                           count as its base             serial result                   its writer end, then a multicast frame on the same
                                                                                         head, whose init finds an ended count of 1
``drop_in_init_cycle``     A drop is taken only after    Readers' decision uses an       Multicast frame, init and the drop of its first
                           the cycle of its frame's      undefined entry                 copy both taken in cycle 0
                           init
``combine_counts_one``     A combined operation adds     Frame left without a release    Multicast frame, init in cycle 0, drop of its first
                           the number of its requests                                    copy and flush of its second taken together in
                           to the ended count                                            cycle 1
``entry_forwarding``       Forwarding compares words,    Readers' decision uses an       Run ``pipeline_frame_state_pair``. Inits of heads 0
                           not entries                   undefined entry                 and 1 in cycles 0 and 1, the second writes back
                                                                                         head 0's entry as it read it, drop on head 0 in
                                                                                         cycle 3
``no_written_flag``        CE-8                          Frame state differs from the    As in CE-8
                                                         serial result
``narrow_count``           Counters of                   Frame state differs from the    Multicast frame, init in cycle 0, whose target
                           ``$clog2(PORTS + 2)`` bits    serial result                   equals its base
=========================  ============================  ==============================  ====================================================

All of them run on ``pipeline_frame_state`` unless the case names another
run. A drop taken in its init's cycle decides in the init's cycle too, so it
reads W before the init writes it. On a head used again it would read the
previous frame's target instead, and the init would then count the drop in
its base and wait for one copy too many. That case follows from the rules
and was not run, because the verifier reports the shorter one first.

A grant that sees the readers' decision of the same cycle was tried as a
deliberate bug and is not in the list, because it breaks nothing. The copy
that the readers' decision ends is really gone, so the answer the grant then
gives is the serial one. A copy of ``pipeline_frame_state`` with the change
was run once outside the make targets and passed with 451,232 states.

The writer stop has no deliberate bug of its own. To the frame-state pipeline
and reclaim a stopped writer looks like an aborted one, which the bad cell
already exercises, and a writer that goes on storing after the flush is
allowed as the delay before it learns of the flush.

Charges and the released-frame count
------------------------------------

Neither Murphi model holds the accounts ``Q``, ``I(p)`` or ``U``. No rule
charges or returns a cell, and no rule counts the pages of a released frame.
What the models check about a copy is the frame-state operation that ends it
and what that operation does to the frame's references and pages.

In the models, a cut-through copy that ends while its writer is active ends
by a walker finish or a flush, and in the pipeline model also by a drop.
That operation takes the copy's reference from the frame state in the same
way whether admission returns the copy's charges at the cut or at the writer
end. The choice changes no frame-state operation, no page and no free list,
so it is outside the models. A finish that waits at the readers' port until
admission can take its cut is one more delay of a request, which the
requesters of both models already raise at any time.

The models also say nothing about when a released frame is counted in ``U``
or about a bound on that time, because they leave out the release unit and
how long a request waits for its port. When the frame state releases a
frame, the message model hands the release to reclaim with the length that
the head page's descriptor holds at that moment, and reclaim walks that many
cells. For a cut-through frame that is the length its writer end wrote. A
design that carries the page count with the release operation, rather than
reading it from the descriptor, is covered by the message model only where
reclaim still walks that length. The model does not check a count taken
from anywhere else, and a count that is too short leaves pages that the
sweeps after traffic recover without a report (see the known gaps).

Admission in the reference model
--------------------------------

The testbench's transaction-level model (``dv/model``) decides every cell of
every copy from the specification's admission rules and keeps the accounts
``Q``, ``I(p)``, the pages charged to a queue and ``U``. It takes the
settings from the commits that a test makes (``MmuModel.commit``), and a core
reset returns them to their reset values.

A cell is decided when the monitor sees its last beat, for all copies of the
frame at once. Under each set of settings that can be active the outcome is:

=============================== =============================================
Copy                            Outcome
=============================== =============================================
Red frame, first cell           Refused, unless the queue may still be below
                                its reservation (see below)
Scheduled class, ``Q < R``      Admitted as a reserved cell
Scheduled class, ``Q >= R``     Refused without overflow, otherwise under the
                                best-effort rule with the class's alpha
Best effort, first cell         Refused while the enqueue backlog is above
                                its mark
Best effort                     Admitted while ``Q < alpha × (S − U)`` and
                                ``I(p)`` is below the port's limit
=============================== =============================================

A store-and-forward copy is charged cell by cell as the frame arrives. A
refused cell drops the copy, returns its charges at once, and a frame left
with no copy is discarded. A refused cut-through copy is cut at the refused
cell, is sent with ``abort`` and keeps its charges until its last beat. It
is charged for the refused cell and each later one only when the writer
stores that cell, which needs another copy that admits it. A cell that only an
open decision admits gives the refused copy an open charge. A
frame with an ingress error returns the charges of its copies by its last
beat. Each copy records the shared cells it charged to ``I(p)`` and returns
exactly those. Returning a copy's charges twice is a model error, and when
the traffic has drained every account must be zero.

The model cannot see when a cell is decided or what ``U`` the compare used,
so each account is kept as a band:

* A decision that may have been open makes its copy optional. Its cells count
  only in the upper bound of ``Q`` and ``I(p)`` until the egress shows
  whether the copy was sent or, when a later copy of the same ingress port
  leaves the queue first, dropped.
* A cell is assumed to be decided within 32 cycles of its last beat
  (``DECISION_LAG``). Over that time, frames that other ports are receiving
  may add one cell in eight cycles each, and copies already granted, or
  queued on a port that is not held, may end. Frames that start after the
  cell are taken to be decided after it. ``U`` is taken over those cycles
  and the 8 before them, and pages may be freed in that time by the walkers
  of the ports that are sending, one a cell, and by reclaim, one a cycle.
* The uncharged pages are the allocated pages seen on ``free_count`` less the
  pages that the model charges. Whatever the open decisions were, ``U`` is at
  least the allocated pages less the reserved parts of all queues.
* The enqueue backlog is estimated from the copies handed on, less one
  enqueue a cycle, with 16 copies of slack upward.
* While a commit is on its way, each cell is decided under the old and the
  new settings and either outcome is taken where they differ. A commit that
  lowers ``S`` admits shared cells under the smaller pool until it applies,
  and it is known to be pending while even the lower bound of ``U``,
  recomputed with the new reservations, is above the new ``S``.

A decision is exact when every bound gives the same outcome, and either
outcome is accepted otherwise. The last open threshold and ingress-limit
decision of each copy is checked again once the copy has left. Its ``Q`` or
``I(p)`` then counts every copy that was charged at the time, was sure or has
been sent since, and had not ended within ``DECISION_LAG`` cycles of the
decision, and the cell must have been below the highest limit that the
bounds allowed. A test that needs exact outcomes holds the
egress ports of its queues (``MmuModel.hold``), which removes the copies that
could end, and keeps its queues well away from a threshold.

The specification leaves these points open, and the model accepts both
outcomes of each:

* whether a red frame's copy to a scheduled queue below its reservation is
  refused (every copy is refused) or admitted (reserved cells are exempt from
  every other limit),
* whether the best-effort rule for a scheduled queue above its reservation
  compares ``Q`` or its shared part ``Q − R``,
* whether the copies of one cell see ``I(p)`` before the charges of the
  others or one after another,
* when the charges of a store-and-forward frame with an ingress error are
  returned, at the bad cell or at the last beat.

Known gaps
----------

* The message model runs in six parts, and the combinations listed under
  the message model are not checked. With two verifier threads the longest
  runs take more than half of the time limit under load
  (``pipeline_frame_state_pair`` 182 s, ``ownership_link_sweep`` 167 s at
  a load average of 18 to 30). With one thread, ``ownership_link_sweep``
  once took 283 s of its 300 s.
* The sweeps after traffic free every page still allocated, also in runs and
  paths without an uncorrectable link. A page that a released frame leaves
  allocated is therefore recovered rather than reported, and the message
  model finds no such leak.
* Deadlock freedom of the message model rests on the verifier's stuck-state
  check and on the argument that its state graph has no other cycle. A
  liveness property was dropped there to stay within the time limit.
* The models follow the interface specification and the design of the split
  frame state. Only the free-list rebuild was compared with the RTL, as
  described above. The frame-state model takes from the RTL only the reading
  of an R word not written since reset (``ism_queue_state_part``), and its
  stages were not compared with ``ism_queue_frame_state``.
* The frame-state model checks neither the release unit nor the bound of 16
  cycles from a copy's end to its count in ``U``. Neither model holds an
  account, so neither checks when a copy's charges are returned (see
  Charges and the released-frame count).
* The admission bands of the reference model rest on its assumed decision
  lag and free rate. A design that decides a cell later than 32 cycles after
  its last beat can fail a test although it follows the specification.
