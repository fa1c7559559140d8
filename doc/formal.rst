Formal proofs
=============

The page allocator, the power manager, the page audit, the queue unit, the
link's reclaim share and the pending commit are checked with SymbiYosys on the
formal build (2 ports, 2 classes, 4 queues, 4 banks of 8 pages, 32 pages in
all, selected by ``ISM_BUILD_FORMAL``). You run every CI task with
``make formal`` (or ``make -C formal all``), which fails unless each task ends
in PASS within its wall-clock limit (``PROOF_TIMEOUT``, 1200 s) and the harness
simulation passes. Work folders and logs are placed in ``build/formal/``.

Yosys reads the sources with ``read_slang``, which defines ``SYNTHESIS``, so
the RTL's own assertions are not read by the prover where they sit inside
``ifndef SYNTHESIS``. They use ``|->`` and ``$onehot0``, which ``read_slang``
refuses. The link unit keeps its assertions outside that guard, so
``formal/strip_assertions.py`` writes copies of its four files to
``build/formal/stripped/`` without them and rewrites the one ``$onehot``
outside an assertion as a function. The prover reads these copies, and the
RTL itself is not changed.

Every harness builds its environment from free inputs and a small shadow model,
so that the same module can be driven by a random testbench in simulation. The
proofs take immediate assertions under ``FORMAL``. The same checks are written
as concurrent assertions outside ``FORMAL`` and run in the simulator (see
Harness simulation below). Each assumption is listed with its reason.

A proof is either unbounded (k-induction or pdr, which holds in every
reachable state) or bounded to a depth, which holds for every run of that many
cycles from reset and says nothing about longer runs.

Page allocator
--------------

Harnesses
~~~~~~~~~

Two harnesses build the environment from free inputs, so that the same module
can be driven by a random testbench in simulation:

* ``formal/ism_alloc_formal.sv`` instantiates ``ism_alloc`` with its four
  banks, the free input slots and the free arbiter.
* ``formal/ism_alloc_bank_formal.sv`` instantiates one ``ism_alloc_bank`` and
  takes frees directly, as the allocator hands them to a bank.

Each harness keeps one shadow bit per page, set when a page is popped and
cleared when its free reaches the bank: at the grant from its input slot in the
four-bank harness, and when it is taken in the one-bank harness. It models the
audit and the link memory, keeps
a copy of each free list as an array (head first, moved by the bank's own push
and pop decisions), and reads the bank's registers through the hierarchy. A
free page can sit in the bump region, the cache, the push FIFO, a list, a
pending list pop, the audit's verdict pipeline, the entry FIFO or the audit's
entry queue, and the checks below name every one of these places.

A page in a free input slot has left its source but has not reached its bank.
The four-bank harness keeps it live until its grant, so every bank check sees
it as allocated, and counts the slot contents apart: the slotted pages are
live, no page sits in two slot entries, and the slot counts close the free
count (``a_free_slots``, ``a_total``, ``a_bank_sum``). The slot entries are
compared with one another only, not with the places of each bank, which keeps
the induction at one step.

The environment is assumed to behave as follows:

* a reset is applied in the first cycle, and may be applied again at any time,
* a pop is made only from a bank that shows ``o_alloc_available``,
* a free source presents only live pages that no input slot holds, at any
  time and on any source, and a page is presented on at most one source in a
  cycle,
* the audit answers every free check exactly three cycles later and never
  refuses it, because no page is freed twice,
* the audit takes cache entries at will, holds at most four per bank and
  answers them in order at will, and never refuses one,
* the link memory answers each list read exactly ``LINK_READ_LATENCY`` cycles
  after its grant and grants list accesses in any pattern,
* chain writes change the link entries of live pages only, at any time,
* no link read is uncorrectable, so no list is cut and no rebuild starts,
* every bank stays awake and is never restarted, and ``i_bank_draining`` is
  free.

Refused frees, list cuts, the rebuild, bank sleep and restart are therefore not
checked by these proofs.


Cache depth and the lists
~~~~~~~~~~~~~~~~~~~~~~~~~

At the formal build the free cache is 8 entries deep, as deep as a bank. The
cache then has room for every free page of its bank, so no free is ever pushed
to a list and no list is popped. ``a_lists_idle`` proves this at that depth.
To reach the lists at 8 pages a bank, the ``lists`` tasks use a copy of
``ism_pkg`` with ``FREE_CACHE_DEPTH`` set to 4. ``formal/Makefile`` writes
this copy to ``build/formal/ism_pkg_cache4.sv`` with ``sed`` and fails if the
line it replaces is missing. The RTL itself is not changed.


Properties
~~~~~~~~~~


====================== ==================================================================
Assertion              Meaning
====================== ==================================================================
``a_pop_not_live``     A popped page is never live, so no page is handed out twice.
``a_total``            ``o_free_count`` equals 32 minus the number of live pages, plus the
                       pages in the free input slots.
``a_bank_sum``         ``o_free_count`` equals the sum of the bank free counts and the
                       free input slot counts.
``a_free_slots``       Every page in a free input slot is live, and no page is in two
                       slot entries.
``a_free_slot_shape``  Each free input slot holds at most two pages, and its pointers
                       agree with its count.
``a_bank_total``       Each bank's free count equals 8 minus its live pages.
``a_free_not_live``    No page held in any of the places listed above is live.
``a_distinct``         No index is held in two of those places at once.
``a_all_held``         Every page is either live or held somewhere in its bank.
``a_bank_held``        The bank free count equals the number of pages it holds.
``a_links``            The link entries join the list copy in order.
``a_read_aligned``     A list read in flight carries the next pointer of its list head.
``a_bank_shape``       Cache, FIFO and list pointers, levels, the frees awaiting a verdict
                       and the entries at the audit agree.
``a_bank_no_loss``     No page is counted as lost.
``a_no_uncount``       No refusal or drop waits in the allocator's late count registers.
``a_lists_idle``       At a cache as deep as the bank, the lists and push FIFO stay empty.
====================== ==================================================================

Requirement (1), free plus allocated pages equal to the total, is
``a_total`` with ``a_bank_total``. Requirement (2), no page on a free list and
in a live chain at once, is ``a_free_not_live`` with ``a_pop_not_live``.
``a_distinct`` and ``a_all_held`` state that nothing is duplicated or lost. The
other assertions strengthen the induction. ``a_total``, ``a_bank_sum``,
``a_free_slots``, ``a_free_slot_shape`` and ``a_no_uncount`` are checked by the
four-bank harness only. A slotted page that is granted leaves the slots, so
``a_free_slots`` with ``a_total`` states that no free is lost or duplicated
between a source and its bank. The order in which a slot hands over its frees
is not part of page conservation and is checked in simulation only, by the
allocator's ``a_slot_order``. The number of live pages in ``a_total``
is summed from the per-bank counts, so that ``a_total`` follows from the bank
checks by addition.


Power manager
-------------

``formal/ism_power_formal.sv`` instantiates ``ism_power``. It models the
free-page count of each bank: an allocation is taken only from a bank in the
allocation set (awake and not draining, as the allocator takes it) and only
while the bank has a free page, and a free is taken only for an allocated page.
The checks read the unit's ports only.

The environment is assumed to behave as follows:

* a reset is applied in the first cycle, and may be applied again at any time,
* the power settings are legal as the commit check accepts them (``MIN_AWAKE``
  from 2 to ``NUM_BANKS``, ``DRAIN_MARK`` above ``WAKE_MARK``, the pressure
  window not below the limit), because the register block refuses any other
  commit. They may change in any cycle,
* ``i_bank_busy`` is low for a shut-down bank, because no access is sent to a
  bank that is not powered (the top level asserts this).

The wake mark rule (at least 0.83 × (``WAKE_LATENCY`` + 32)) is not assumed,
so the proof holds for any marks. At 32 pages the rule leaves no room for a
drain.

================================ =====================================================
Assertion                        Meaning
================================ =====================================================
``a_power_floor``                At least 2 banks are powered (awake, waking or
                                 draining).
``a_power_minimum``              While ``MIN_AWAKE`` has held since reset, at least
                                 ``MIN_AWAKE`` banks are powered.
``a_power_fall``                 A bank is shut down only while more than
                                 ``MIN_AWAKE`` banks are powered.
``a_power_alloc_set``            The allocation set holds no waking or shut-down bank.
``a_power_set_kept``             A bank in the allocation set is neither waking nor
                                 shut down in the next cycle, so an allocation decided
                                 on the set never reaches a bank that has just gone.
``a_power_shutdown_empty``       A bank is shut down only if in the cycle before all
                                 its pages were free and no access was pending.
``a_power_off_free``             Every page of a shut-down bank is free.
================================ =====================================================

A raised ``MIN_AWAKE`` wakes banks one at a time, so ``a_power_minimum`` is
checked only while the setting has not changed since reset. ``a_power_fall``
covers a change: the count never falls while it is at or below the setting.

Link reclaim share
------------------

``formal/ism_reclaim_share_formal.sv`` instantiates ``ism_link`` with its banks,
the scrubber and error injection, and watches reclaim reads of one page chosen
freely at reset (``i_watched_page``). It counts the cycles a read of that page
has waited at the head of reclaim's input slot, and ``a_reclaim_share`` states
that the read is granted within ``RECLAIM_SHARE`` cycles, that is, after at
most ``RECLAIM_SHARE`` − 1 cycles of waiting. A share of 0 acts as 1.

The environment is assumed to behave as follows:

* a reclaim read is held, with its page, until it is taken, as reclaim does,
* ``RECLAIM_SHARE`` and ``LIGHT_SLEEP_IDLE`` do not change after reset, and
  ``RECLAIM_SHARE`` is not 0, because the commit check refuses 0,
* no chain write and no free-list write names the watched page. A queued
  chain write or a slotted list write to the page holds a reclaim read of it
  back, and scheduled walks can hold that write off without bound, so the
  bound is proved only for pages that no write names. That reclaim never reads
  a page with a write still pending is not checked here,
* the bank of the watched page stays on, because a shut-down bank holds no
  allocated page. Every bank that is on is also awake and none drains, so the
  scrubber's choice of banks is not varied here,
* a reclaim read is presented only when the reclaim busy input was high in
  the cycle before, as reclaim raises it in the cycle in which it takes a
  frame. The link checks this rule in simulation (``a_reclaim_busy_ahead``),
  and the reclaim unit, which raises its pending output while it is busy or a
  release or discard waits at its input, checks that every link read follows a
  cycle with it high (``a_pending_ahead``).

``reclaim_share_prove`` leaves the share and ``LIGHT_SLEEP_IDLE`` free, and
``reclaim_share_sleep_prove`` pins the share to 1 with light sleep on. Both run
in ``make formal``.

Walks, list accesses, other reclaim reads, scrubber reads, error injection and
the settings of the scrubber are free. The induction is strengthened by four
further assertions, which read the link's wait count, reclaim slot, chain
queues and list slots through the hierarchy: the harness count equals the
link's own, the reclaim slot holds at most two reads, the bank of every
slotted reclaim read is out of light sleep, and every list slot holds at most
two accesses while no queued chain write or slotted list write names the
watched page.

Page audit
----------

``formal/ism_audit_formal.sv`` instantiates ``ism_audit`` with its banks and
scanners and checks it at its ports only, so the checks hold whether the page
state sits in flops or in memories behind ``ism_sram_1r1w``. The harness keeps
one shadow bit per page, set by an allocation and cleared by a free when they
are presented. From it the harness expects each verdict: an allocation of an
allocated page and a free of a free page are refused, and a cache entry of an
allocated page is refused. Because a cache entry does not change a page's
state and may name any page at any time, the entry verdicts show every page's
state.

The environment is assumed to behave as follows:

* allocations, frees and cache entries name any page, double allocations and
  double frees included, with at most one allocation and one free a cycle,
* a request on a page is presented only after the verdict of the previous
  request on that page, and an allocation, a free and a cache entry of one page
  are not presented in the same cycle. Requests on other pages of the same
  memory word may come in every cycle, so the forwarding of recent writes is
  checked,
* a bank goes to sleep only with no page allocated and no request in flight,
  and takes no request while asleep, because the power manager shuts down only
  empty, idle banks,
* the rebuild and the leak sweep are not started. Their inputs, and the
  epochs with an active writer, are tied off.

================================ =====================================================
Assertion                        Meaning
================================ =====================================================
``a_audit_free_verdict``         Each free is answered three cycles later, for its page,
                                 refused exactly when the page was free.
``a_audit_entry_verdict``        Cache entries are answered in order, each refused
                                 exactly when its page was allocated.
``a_audit_fault_counts``         The page faults of each cycle that the audit hands
                                 to the register file count every refused allocation
                                 and entry, and every refused free.
``a_audit_fault_events``         The double-allocation and double-free events follow
                                 the refusals.
``a_audit_allocated``            ``AUDIT_ALLOCATED`` follows the allocations taken and
                                 the verdicts, and never exceeds ``NUM_PAGES``.
================================ =====================================================

An allocation's refusal has no port of its own. It shows in the page faults of
the cycle, in the event and in ``AUDIT_ALLOCATED``. The register file counts and
clears ``PAGE_FAULTS`` itself, so its clears and saturation are outside this
proof.

Queue unit
----------

``formal/ism_queue_formal.sv`` instantiates ``ism_queue`` and checks it at its
ports against a shadow of tagged copies. Each accepted frame adds one tag, its
head page, to the shadow queue of each destination. A grant must take the
oldest tag of its queue, and a flush removal (``o_flushed_valid``) takes the
oldest tag of the flushed queue. A shadow of frames keeps, for each head page,
whether the frame is live, whether it has several copies, and how many of its
copies are still to end. A walker model takes each grant: a shared copy ends
with a finish to the frame state, another copy ends when the walker is done
with it. A cut-through frame counts as shared, because its writer holds a
reference of its own.

The cut-through writers are free inputs as well: the writer state and limit of
each ingress port, and the writer end. The harness keeps, for each writer,
whether the queue unit has taken its frame, which copies the queue unit cut
under it (``o_flush_cut_valid``), and the last writer end taken from it with
the limit in force then.

The environment is assumed to behave as follows:

* frames have at least one destination, and a walker finishes with the lone,
  cut and aborted flags low, so no release frees the head page only and no
  walker cuts a copy. Aborted finishes and walker cuts are not checked,
* a frame's head page is not the head of a frame that is live or being walked,
  because the write pipeline takes a fresh page for every frame,
* a frame is enqueued only while every queue it goes to holds fewer than 4
  copies in the shadow, which keeps the harness small. ``a_queue_no_drop``
  checks that no copy is then dropped for lack of a copy entry,
* a walker finishes only the copy it was granted, one at a time,
* scheduler requests, the core's open state, release ready and flush commands
  are free,
* the writers keep the rules below, each an ``assume property`` in the
  harness. The fields of the writer state and end that no rule names are free.

================================ =====================================================
Assumption                       Rule, and why the write pipeline keeps it
================================ =====================================================
``u_writer_release``             A writer's ``active`` falls exactly in the cycle
                                 after the queue unit takes its end, because the
                                 context releases the writer when the end is taken.
``u_writer_head``                The head does not change while the writer is active.
                                 It is set at the writer start only.
``u_writer_cut_rises``           No ``cut`` bit falls while the writer is active.
                                 Refusals are cleared at a writer start only.
``u_writer_limit``               ``i_writer_limit`` does not change while the writer
                                 is active. It is taken at a cut-through first cell,
                                 and the pick holds such a cell back while the port's
                                 writer is active.
``u_writer_enqueue``             A cut-through frame is enqueued once, while its
                                 writer is active on its head, and no other frame
                                 takes an active writer's head. The frame leaves the
                                 allocation stage with the writer start and reaches
                                 the queue unit through the hold, by which time the
                                 writer is active, and the end waits for the enqueue.
``u_writer_end_frame``           A writer end names its writer's active head, and
                                 comes after the queue unit took that frame.
``u_writer_end_cut``             The end's ``cut`` holds every refusal of the writer
                                 state, and otherwise only copies that the queue unit
                                 cut under that writer. The end is loaded after the
                                 frame's last cell, and admission cuts a copy only
                                 after the queue unit's cut.
``u_writer_end_lengths``         The end's length, and the refused cells of each copy
                                 refused in the writer state, are within the writer's
                                 limit. A frame is held to the maximum of its first
                                 beat, and the cells stored before a bad or refused
                                 cell are full ones.
================================ =====================================================

The write pipeline keeps further rules, which the testbench follows but the
proof does not assume, because ``queue_bmc`` passed without them: no writer is
active in the first cycle after a reset, a writer starts on a page that no live
frame or other writer holds, and a writer end is held unchanged until it is
taken.

================================ =====================================================
Assertion                        Meaning
================================ =====================================================
``a_queue_order``                A grant takes the oldest copy of its queue, and the
                                 queue is not empty.
``a_queue_not_flushing``         No grant is made on a queue while its flush is busy.
``a_queue_one_grant``            At most one grant a cycle.
``a_queue_flushed``              A flush removal is made only from a queue that holds a
                                 copy.
``a_queue_no_drop``              No copy is dropped for lack of a copy entry.
``a_queue_release``              A frame is released only while live and after all its
                                 copies have ended, so only once.
``a_queue_nonempty``             ``o_q_nonempty`` is high only for a queue that holds a
                                 copy.
``a_queue_lone_timing``          The lone answer of each shared grant comes on its
                                 port exactly four cycles after the grant, and at no
                                 other time.
``a_queue_refused_not_lone``     A shared grant is not answered lone if its port's bit
                                 was set in its frame's writer-state ``cut`` while the
                                 writer was active on that frame, or in the frame's
                                 writer end once the queue unit had taken it.
``a_queue_refused_marked``       Such a grant reaches the frame state marked cut in
                                 the next cycle.
``a_queue_bound_export``         While ``o_q_head_bound`` of a queue is high,
                                 ``o_q_head_length`` equals the limit of the head
                                 frame's ingress port, whose writer is still active on
                                 that frame, or, once the writer end is taken, the
                                 end's length for that port (the refused cells of a
                                 refused copy). It never exceeds the limit in force
                                 at the frame's start.
================================ =====================================================

Together these state that every copy leaves its queue once, by a grant or a
flush removal and in order, and that nothing is taken from an empty or flushing
queue. A flush removal names its queue only, so a removal of the wrong copy is
seen at the next grant of that queue or at the frame's release.

The writer checks are ``assert property`` statements that the prover and the
simulator both read. ``a_queue_refused_marked`` and ``a_queue_bound_export``
read the queue unit through the hierarchy: the first reads the frame state's
grant input, and the second names the exported frame by the head copy that
the queue unit caches, because after a grant the export still describes the
granted frame until the next head is installed. The first shared grant comes
at step 5, so its lone answer comes at step 9, after the 9 steps (0 to 8) of
``queue_bmc``, and the answer to a grant refused by its writer is first reached
at step 10 (``c_writer_cut_grant``). The bounded proof therefore checks no lone
answer, and ``a_queue_refused_marked`` stands in for
``a_queue_refused_not_lone`` there. The harness simulation checks both.

Pending commit
--------------

``formal/ism_commit_formal.sv`` instantiates ``ism_csr_settings`` and
``ism_admit_candidate`` side by side, each on free inputs. ``a_commit_applies``
states that a pending commit applies in the cycle in which a reported shared use
at or below the new ``SHARED_SIZE`` arrives, unless it is cancelled in that
cycle. While a commit that lowers the size is pending, the shared limit output
shows the new size, which the check reads. ``a_candidate_period`` states that
the candidate scan reports once every ``NUM_QUEUES`` cycles, and
``a_candidate_use`` that a report made after the depths, the reservations and
the uncharged pages have not changed for ``NUM_QUEUES`` + 3 cycles carries
their shared use. ``a_commit_state`` strengthens the induction (a pending commit
lowers the size, the scan is in step).

Together they give the bound: once the shared use under the new reservations
has settled at or below the new size, a pending commit applies within
2 × ``NUM_QUEUES`` + 3 cycles, 11 cycles at the formal build. The bound follows
from the checks by reasoning and is not checked as one property, because the
two units are driven apart. The specification gives no bound for this.

At the formal build every commit is refused by the pool check, because the
commit margin of 512 pages is larger than the build's 32 pages. The commit
tasks therefore use a copy of ``ism_pkg`` with ``COMMIT_MARGIN`` set to 0, which
``formal/Makefile`` writes to ``build/formal/ism_pkg_margin0.sv``. The reset
``DRAIN_MARK`` of the formal build (half a bank, 4) is below the reset
``WAKE_MARK`` (256), so a commit is also refused until ``DRAIN_MARK`` is
written.

The environment is assumed to behave as follows:

* no settings write comes while a commit is checked or pending, because the
  register bridge refuses it (the RTL asserts this),
* the candidate use, its valid, the depths, reservations and uncharged pages
  are free.

Results
-------

The run times are from one ``make formal`` run with ``FORMAL_JOBS=2`` on a
machine shared with other jobs, and include the time to read the design.

=============================== ========= ===== ================ ============= ======= ==============================
Make target                     Harness   Cache Engine           Kind          Run     Result
                                          depth                                time
=============================== ========= ===== ================ ============= ======= ==============================
``alloc_prove``                 4 banks   8     smtbmc bitwuzla  unbounded,    253 s   PASS, measured alone under
                                                                 k = 1                 load
``alloc_bank_lists_prove``      1 bank    4     smtbmc bitwuzla  unbounded,    112 s   PASS
                                                                 k = 1
``alloc_bank_prove``            1 bank    8     smtbmc bitwuzla  unbounded,    25 s    PASS
                                                                 k = 1
``alloc_cover``                 4 banks   8     smtbmc yices     14 cycles     7 s     PASS, every cover reached
``alloc_lists_cover``           4 banks   4     smtbmc yices     30 cycles     35 s    PASS, every cover reached
``alloc_bank_lists_cover``      1 bank    4     smtbmc yices     30 cycles     35 s    PASS, every cover reached
``power_prove``                 power           abc pdr          unbounded     5 s     PASS
``power_cover``                 power           smtbmc yices     24 cycles     1 s     PASS, every cover reached
``reclaim_share_prove``         link            smtbmc bitwuzla  unbounded,    2 s     PASS
                                                                 k = 3
``reclaim_share_sleep_prove``   link            smtbmc bitwuzla  unbounded,    15 s    PASS, measured alone under load
                                                                 k = 3
``reclaim_share_cover``         link            smtbmc yices     12 cycles     2 s     PASS, every cover reached
``audit_bmc``                   audit           abc bmc3         12 cycles     79 s    PASS, bounded
``audit_cover``                 audit           smtbmc yices     10 cycles     19 s    PASS, every cover reached
``queue_bmc``                   queue           smtbmc yices     9 cycles      239 s   PASS, bounded, with the
                                                                                       writer inputs
``queue_cover``                 queue           smtbmc yices     16 cycles     79 s    PASS, every cover reached,
                                                                                       with the writer inputs
``commit_prove``                commit          smtbmc bitwuzla  unbounded,    42 s    PASS
                                                                 k = 8
``commit_cover``                commit          smtbmc yices     20 cycles     2 s     PASS, every cover reached
``alloc_lists_prove``           4 banks   4     smtbmc bitwuzla  unbounded,    1254 s  PASS, run by ``make -C
                                                                 k = 1                 formal open``
``audit_deep_bmc``              audit           abc bmc3         14 cycles     420 s   PASS, bounded, run by
                                                                                       ``make -C formal open``
=============================== ========= ===== ================ ============= ======= ==============================

``make formal`` took 5 minutes 26 seconds of wall time with ``FORMAL_JOBS=2``
(the default) while the machine's load average was about 9 on 8 cores. The
two allocator inductions ran side by side first, then the other tasks two at a
time, then the harness simulation. That run measured every time above except
those of ``alloc_lists_prove``, measured in an earlier run beside
``alloc_prove`` (957 s of processor time) and not run again after the
allocator's refill mark changed, and of ``audit_deep_bmc`` and
``reclaim_share_sleep_prove``, each measured alone. The target is about 10 minutes, and it is met.

The queue rows were measured after the harness took the writer inputs, by
``make -C formal queue_bmc queue_cover`` with the two tasks side by side while
the load average was about 9 to 12 on 8 cores. ``queue_bmc`` used 212 s of
processor time and ``queue_cover`` 67 s. Before the change, ``queue_bmc`` took
124 s run alone at a load average of about 12 (81 s in the ``make formal``
run). No whole ``make formal`` run was made after the change.

The allocator rows above predate the free input slots. With the slots, the
allocator tasks were run one at a time on a machine whose load average was 21
to 28 on 8 cores, and no whole ``make formal`` run was made:

================================ ============== ================ ==============================
Make target                      Run time       Processor time   Result
================================ ============== ================ ==============================
``alloc_prove``                  1081 s         286 s            PASS, k = 1
``alloc_bank_lists_prove``       265 s          188 s            PASS, k = 1
``alloc_bank_prove``             40 s                            PASS, k = 1
``alloc_cover``                  52 s                            PASS, every cover reached
``alloc_lists_cover``            208 s                           PASS, every cover reached
``alloc_bank_lists_cover``       98 s                            PASS, every cover reached
================================ ============== ================ ==============================

The run time of ``alloc_prove`` follows the machine's load, and its processor
time is the steadier figure: a run on the RTL before the last change to the
total free count took 654 s and 280 s of processor time. At the load of the earlier ``make formal`` run it
would be expected near 300 s, but this was not measured, and at the load above
it came within 120 s of the limit. With the slots, a free reaches the cache two
cycles later, so ``alloc_cover`` searches 18 cycles, and a full cache is reached
at cycle 14 (12 with a 4-entry cache), a full free input slot at cycle 10.

With the allocator refilling its cache to half, the first list push is reached
at cycle 13, the first list pop at cycle 20 and the first link response at
cycle 22 in the one-bank harness with a 4-entry cache, so both list covers run
to 30 cycles. In the four-bank harness at the formal build, the first pop is
reached at cycle 4, the first free at cycle 5 and a full cache at cycle 10.
The power covers reach a drain at cycle 5, a shutdown at 6 and a wake after a
shutdown at 7. The audit covers reach a double free at cycle 5 and a double
allocation at 9. The queue covers reach a grant at cycle 5, a flush removal at
7, a bound head showing its limit and one showing its writer end's length at 6,
the lone answer to a grant that its writer had refused at 10, a flush of two
copies done at 11 and a release at 12. The commit covers
reach a pending commit and its application at cycle 8.

Requirements (1) and (2) are proved without a bound at 4 banks and 32 pages on
the formal build (``alloc_prove``). At that build the lists are never used, so
``make formal`` proves the list paths without a bound on one bank with a
4-entry cache (``alloc_bank_lists_prove``) and covers them on four banks
(``alloc_lists_cover``). ``alloc_lists_prove`` proves them without a bound on
four banks with a 4-entry cache, and is kept out of ``make formal`` for its run
time.

Mutants
~~~~~~~

To see that the new checks can fail, deliberate test bugs were applied to
copies of the RTL in ``build/`` (never to the RTL) and the task run once:

=============================================== ======================== ==========================================
Deliberate test bug                             Task                     Result
=============================================== ======================== ==========================================
``ism_power``: a busy bank counts as empty      ``power_prove``          ``a_power_shutdown_empty`` fails, step 6
``ism_link``: reclaim boost one cycle late      ``reclaim_share_prove``  ``a_reclaim_share`` fails, step 1
``ism_audit_bank``: entry of index 0 never      ``audit_bmc``            ``a_audit_entry_verdict`` fails, step 8
refused
``ism_audit_bank``: newest write not forwarded  ``audit_bmc``            ``a_audit_entry_verdict`` fails, step 6
``ism_queue_copy_store``: link written one      ``ism_queue_sim``,       ``a_queue_order_sim``, ``a_queue_release_sim``
entry off                                       seed 1                   and RTL assertions fail
``ism_admit_candidate``: uncharged pages left   ``commit_prove``         ``a_candidate_use`` fails, step 6
out of the use
``ism_queue``: writer-state refusal left out    ``queue_bmc``            ``a_queue_refused_marked`` fails, step 7
of the grant's cut flag
``ism_queue``: the same bug                     ``ism_queue_sim``,       ``a_queue_refused_marked`` and
                                                seed 1                   ``a_queue_refused_not_lone`` fail
``ism_queue_heads``: held writer end not shown  ``queue_bmc``            ``a_queue_bound_export`` fails, step 6
at a bound head
``ism_queue_heads``: the same bug               ``ism_queue_sim``,       ``a_queue_bound_export`` fails
                                                seed 1
=============================================== ======================== ==========================================

Harness simulation
------------------

``make -C formal sim`` (part of ``make formal``) runs the concurrent
assertions of every harness in the simulator, with the RTL's own assertions
alongside them. The testbenches (``formal/*_sim.sv``) drive the harness's free
inputs at random within the same rules as the proofs' assumptions, change
their rates every few hundred cycles and apply a reset now and then. The
allocator benches run at the formal build's cache depth and at 4 entries, the
other benches on the formal build as it is (the commit bench on the package
copy without the margin). Every bench runs for 50,000 cycles with seeds 1 to 6.
A run fails on any failed assertion or error line, if the simulator is missing,
if the run does not reach its end, or if it made too little of the traffic its
checks are about (pops and frees; list pushes and pops at 4 entries; drains,
shutdowns and wakes; reads of the watched page; double allocations, double
frees, refused entries, and allocations refused while every page is allocated;
grants, flush removals, releases, cut-through frames, writer ends, answers to
refused copies and bound exports; pending and applied commits). The simulator
commands are in ``tools/formal_sim.mk``. The queue bench drives the writers as
the write pipeline does, and the simulator checks the writer rules, which are
concurrent assumptions, as it runs.

One RTL assertion is turned off in one bench. The power bench turns off the
wake mark rule, which at 32 pages leaves no room for a drain.

In the ``make formal`` run above all 60 runs passed. Each allocator run made
about 11,000 to 13,000 pops and as many frees, and with a 4-entry cache each
four-bank run pushed 1,550 to 1,830 pages to a list and each one-bank run 960
to 1,110. Each power run made 115 to 245 drains, 112 to 206 shutdowns and 100
to 195 wakes. Each link run read the watched page 4,300 to 5,000 times, and
its longest wait was 12 cycles, the largest share drawn. Each audit run made
about 16,000 to 19,000 allocations and as many frees, 4,600 to 6,200 refused
frees and 21,700 to 30,100 refused entries. Each queue run enqueued about 7,700
to 8,300 frames and made 6,200 to 7,200 grants, about 1,000 flushes with 2,500
to 3,000 removals, and 3,200 to 3,600 releases. Each commit run left 340 to
363 commits pending and applied about 1,050 to 1,120.

After the queue harness took the writer inputs, the queue bench alone was run
(``make -C formal sim SIM_BENCHES= UNIT_BENCHES=ism_queue_sim``), and all 6
runs passed. Each run enqueued 7,500 to 8,200 frames, 2,880 to 3,070 of them
cut-through, took as many writer ends less the few cut off by a reset, and made
6,100 to 7,000 grants, 960 to 1,130 flushes with 2,530 to 2,920 removals and
4,790 to 5,190 releases. It answered 181 to 238 grants of refused copies and
showed a bound head's limit in 2,300 to 2,680 cycles.

To see that a fault stops the allocator benches, two deliberate test bugs were
applied to copies of ``ism_alloc_bank`` (never to the RTL) and run with seed 1.
With bit 0 of a bump index cleared on its way to the entry FIFO, ``a_distinct`` failed in both
benches at the formal build. With a pushed page linked to the head of the other
list, ``a_links`` failed in both benches with a 4-entry cache. Both runs exited
with an error. The second bug also stops ``alloc_bank_lists_prove``: its
induction step fails at ``a_links`` within seconds, so the task ends without
PASS. That is a failed induction step, not a trace from reset, because the
proof's base case covers one cycle.

Open work
---------

``make -C formal open`` runs ``alloc_lists_prove`` and ``audit_deep_bmc`` with
a limit of their own (``OPEN_TIMEOUT``, 2400 s). Both passed before the
allocator's free input slots, but their run times are far above the target, so
they are not part of ``make formal``. ``alloc_lists_prove`` has not been run
with the slots.

The inductions of the allocator need bitwuzla. With yices, the four-bank
induction at the formal build had not finished after five minutes and the
one-bank induction after four, and abc pdr had not finished the four-bank
proof after five minutes, all on the allocator before the audit was connected.

The audit and queue checks are bounded:

* ``audit_bmc`` holds to 12 cycles, and ``audit_deep_bmc`` to 14. Each further
  cycle took two to four times as long as the one before. abc pdr had not closed the
  audit after about four minutes. An unbounded proof would need invariants over the page
  state memories, which the harness does not read so that it holds for either
  organisation of them.
* ``queue_bmc`` holds to 9 cycles. The grant, flush, release and writer
  covers are reached at steps 5 to 12, so most runs that the checks are about
  are longer than the proof, and no lone answer falls within it. With depth
  16, step 9 had not finished after 19 minutes, and abc bmc3 had not finished
  step 9 after three minutes, both before the harness took the writer inputs.
  With the writer inputs and depth 12, which would reach the answer to a
  refused grant, step 9 had not finished after 27 minutes (on a version of the
  harness that also assumed the rules the testbench keeps). The harness
  simulation is the deeper check of the queue unit.

The flush bound of the specification (done within 4 × ``n`` + 32 cycles after
it takes effect, and taking effect within 16 cycles of the write) is not
proved, because a flush of 4 copies needs more cycles than the queue proof
reaches. The queue bench measures it instead: from the accepted write to
``o_flush_done`` it allows 4 × ``n`` + 48 cycles and fails a longer flush.
In the ``make formal`` run the longest flush of each queue run left 41 to 44
cycles of that allowance unused, so every flush was done within 4 × ``n`` + 7
cycles of its write. This is random traffic on the formal build with at most 4
copies a queue, not a proof of the bound.

These parts are not checked by any proof:

* the allocator's refused frees and refused cache entries, list cuts, the
  lost count formed in the cycle after a cut, the rebuild, rebuild pushes, the
  retirement of lost pages, bank sleep, restart, the order in which a free
  input slot hands over its frees and the drain flag of the free sources (the
  allocator proofs model the audit),
* the audit's rebuild and leak sweep,
* the queue unit's copy-pool drops, charge returns, flush cuts, walker cuts,
  aborted finishes and the head length of a queue whose head is not bound,
  and the lone answer at its port, which comes after the depth of
  ``queue_bmc``,
* the writer rules that the queue proof assumes, which were found by reading
  the write pipeline (the limit rule rests on the pick holding a cut-through
  first cell while its port's writer is active),
* that the allocator takes only banks of the allocation set, which its own
  assertion checks in simulation, and that every released frame is released
  at all (the queue checks are safety checks),
* the pending commit across the register bridge and admission's queue depths.

The allocator harnesses model the audit, with its fixed three-cycle verdict and
in-order answers to at most four cache entries a bank. The one-bank harness
also stands in for the free arbiter.

The list proofs run on a copy of the package with a 4-entry cache, and the
commit proofs on a copy without the commit margin. A formal build whose cache
is smaller than its bank and whose margin fits its pages, set in the package
under ``ISM_BUILD_FORMAL``, would let them run on the package as it is. That is
a change to the RTL and has not been made.

No proof has been written for the queue frame state's reference count beyond
the release check above.
