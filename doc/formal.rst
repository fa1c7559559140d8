Formal proofs
=============

The page allocator is checked with SymbiYosys on the formal build (2 ports,
2 classes, 4 banks of 8 pages, 32 pages in all, selected by
``ISM_BUILD_FORMAL``). You run every passing task with ``make formal`` (or
``make -C formal all``), which fails unless each task ends in PASS within its
wall-clock limit (``PROOF_TIMEOUT``, 1200 s) and the harness simulation passes.
Work folders and logs are placed in ``build/formal/``. Yosys reads the sources
with ``read_slang``, which defines ``SYNTHESIS``, so the RTL's own assertions
are not read by the prover. They use ``|->`` and ``$onehot0``, which
``read_slang`` refuses.

Harnesses
---------

Two harnesses build the environment from free inputs, so that the same module
can be driven by a random testbench in simulation:

* ``formal/ism_alloc_formal.sv`` instantiates ``ism_alloc`` with its four
  banks and the free arbiter.
* ``formal/ism_alloc_bank_formal.sv`` instantiates one ``ism_alloc_bank`` and
  takes frees directly, as the allocator hands them to a bank.

Each harness keeps one shadow bit per page, set when a page is popped and
cleared when its free is taken. It models the audit and the link memory, keeps
a copy of each free list as an array (head first, moved by the bank's own push
and pop decisions), and reads the bank's registers through the hierarchy. A
free page can sit in the bump region, the cache, the push FIFO, a list, a
pending list pop, the audit's verdict pipeline, the entry FIFO or the audit's
entry queue, and the checks below name every one of these places.

The environment is assumed to behave as follows:

* a reset is applied in the first cycle, and may be applied again at any time,
* a pop is made only from a bank that shows ``o_alloc_available``,
* a free source presents only live pages, at any time and on any source, and
  a page is presented on at most one source in a cycle,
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
-------------------------

At the formal build the free cache is 8 entries deep, as deep as a bank. The
cache then has room for every free page of its bank, so no free is ever pushed
to a list and no list is popped. ``a_lists_idle`` proves this at that depth.
To reach the lists at 8 pages a bank, the ``lists`` tasks use a copy of
``ism_pkg`` with ``FREE_CACHE_DEPTH`` set to 4. ``formal/Makefile`` writes
this copy to ``build/formal/ism_pkg_cache4.sv`` with ``sed`` and fails if the
line it replaces is missing. The RTL itself is not changed.

Properties
----------

==================== ==================================================================
Assertion            Meaning
==================== ==================================================================
``a_pop_not_live``   A popped page is never live, so no page is handed out twice.
``a_total``          ``o_free_count`` equals 32 minus the number of live pages.
``a_bank_sum``       ``o_free_count`` equals the sum of the bank free counts.
``a_bank_total``     Each bank's free count equals 8 minus its live pages.
``a_free_not_live``  No page held in any of the places listed above is live.
``a_distinct``       No index is held in two of those places at once.
``a_all_held``       Every page is either live or held somewhere in its bank.
``a_bank_held``      The bank free count equals the number of pages it holds.
``a_links``          The link entries join the list copy in order.
``a_read_aligned``   A list read in flight carries the next pointer of its list head.
``a_bank_shape``     Cache, FIFO and list pointers, levels, the frees awaiting a verdict
                     and the entries at the audit agree.
``a_bank_no_loss``   No page is counted as lost.
``a_no_uncount``     No refusal or drop waits in the allocator's late count registers.
``a_lists_idle``     At a cache as deep as the bank, the lists and push FIFO stay empty.
==================== ==================================================================

Requirement (1), free plus allocated pages equal to the total, is
``a_total`` with ``a_bank_total``. Requirement (2), no page on a free list and
in a live chain at once, is ``a_free_not_live`` with ``a_pop_not_live``.
``a_distinct`` and ``a_all_held`` state that nothing is duplicated or lost. The
other assertions strengthen the induction. ``a_total``, ``a_bank_sum`` and
``a_no_uncount`` are checked by the four-bank harness only. The number of live pages in ``a_total``
is summed from the per-bank counts, so that ``a_total`` follows from the bank
checks by addition.

Results
-------

=============================== ======== ===== ================ ============ ======= ========================
Make target                     Harness  Cache Engine           Depth        Run     Result
                                         depth                               time
=============================== ======== ===== ================ ============ ======= ========================
``alloc_prove``                 4 banks  8     smtbmc bitwuzla  k-induction, 317 s   PASS, unbounded
                                                                k = 1
``alloc_bank_prove``            1 bank   8     smtbmc bitwuzla  k-induction, 60 s    PASS, unbounded
                                                                k = 1
``alloc_bank_lists_prove``      1 bank   4     smtbmc bitwuzla  k-induction, 323 s   PASS, unbounded
                                                                k = 1
``alloc_cover``                 4 banks  8     smtbmc yices     14 cycles    19 s    PASS, every cover reached
``alloc_lists_cover``           4 banks  4     smtbmc yices     30 cycles    50 s    PASS, every cover reached
``alloc_bank_lists_cover``      1 bank   4     smtbmc yices     30 cycles    55 s    PASS, every cover reached
``alloc_lists_prove``           4 banks  4     smtbmc bitwuzla  k-induction, 1254 s  PASS, unbounded,
                                                                k = 1                run by ``make -C
                                                                                     formal open``
=============================== ======== ===== ================ ============ ======= ========================

``make formal`` took 8 minutes 16 seconds of wall time, with the two
k-induction proofs of 317 s and 323 s running side by side
(``FORMAL_JOBS=2``, the default) and the harness simulation after them. The
run times were measured in that run while the machine's load average was about
24 on 8 cores. The two long proofs took 215 s and 254 s of processor time, and
``alloc_bank_prove`` took 44 s. The target is a few minutes, and it is not
met.

With the allocator refilling its cache to half, the first list push is
reached at cycle 13, the first list pop at cycle 20 and the first link
response at cycle 22 in the one-bank harness with a 4-entry cache, so both
list covers run to 30 cycles. The two cover run times above were measured
alone, after the refill mark changed; the other times come from the run
described above, before it. In the four-bank harness at the
formal build, the first pop is reached at cycle 4, the first free at cycle 5
and a full cache at cycle 11.

A k-induction proof holds in every reachable state, not only for a number of
cycles after reset.

Requirements (1) and (2) are therefore proved without a bound at 4 banks and 32
pages on the formal build (``alloc_prove``). At that build the lists are never
used, so ``make formal`` proves the list paths without a bound on one bank
with a 4-entry cache (``alloc_bank_lists_prove``) and covers them on four
banks (``alloc_lists_cover``). ``alloc_lists_prove`` proves them without a
bound on four banks with a 4-entry cache. It took 1254 s of wall time (957 s
of processor time) while ``alloc_prove`` ran beside it, so it is kept out of
``make formal``. It was not run again after the refill mark changed.

Harness simulation
------------------

``make -C formal sim`` (part of ``make formal``) runs the concurrent
assertions of both harnesses in the simulator. These are the same checks as
the proof's immediate assertions, written as ``assert property`` outside
``FORMAL``, and the RTL's own assertions run alongside them. The testbenches
``formal/ism_alloc_sim.sv`` and ``formal/ism_alloc_bank_sim.sv`` drive the
harness's free inputs at random, change the pop, free and grant rates every few
hundred cycles and apply a reset now and then. Each bench runs for 50,000
cycles with seeds 1 to 6, at the formal build's cache depth and at 4 entries.
A run fails on any failed assertion or error line, if the simulator is missing,
if the run does not reach its end, if it made too few pops and frees, or, at 4
entries, if no list was pushed and popped. The simulator commands are in
``tools/formal_sim.mk``.

In the ``make formal`` run above all 24 runs passed. Each made about 11,000
to 13,000 pops and as many frees, and with a 4-entry cache each four-bank run
pushed 3,200 to 3,500 pages to a list and each one-bank run 1,350 to 1,700. To
see that a fault stops the run, two deliberate test bugs were applied to copies
of ``ism_alloc_bank`` (never to the RTL) and run with seed 1. With bit 0 of a
bump index cleared on its way to the entry FIFO, ``a_distinct`` failed in both
benches at the formal build. With a pushed page linked to the head of the other
list, ``a_links`` failed in both benches with a 4-entry cache. Both runs exited
with an error. The second bug also stops ``alloc_bank_lists_prove``: its
induction step fails at ``a_links`` within seconds, so the task ends without
PASS. That is a failed induction step, not a trace from reset, because the
proof's base case covers one cycle.

Open work
---------

``make -C formal open`` runs ``alloc_lists_prove`` with a limit of its own
(``OPEN_TIMEOUT``, 2400 s). It passes, but its run time is far above the
target, so it is not part of ``make formal``.

The inductions need bitwuzla. With yices, the four-bank induction at the
formal build had not finished after five minutes and the one-bank induction
after four, and abc pdr had not finished the four-bank proof after five
minutes, all on the allocator before the audit was connected.

These parts of the allocator are not checked by the proofs:

* refused frees and refused cache entries, so the audit's refusal of a double
  free is not proved here,
* list cuts, the rebuild, rebuild pushes and the retirement of lost pages,
* bank sleep, restart and the drain flag of the free sources.

The audit is a model in both harnesses, not the RTL. Its fixed three-cycle
verdict and its in-order answers to at most four cache entries a bank are
assumptions here. The one-bank harness also stands in for the free arbiter:
it takes a free only when the bank shows room, as the arbiter does, and the
four-bank proof is what checks the arbiter itself.

The list proofs run on a copy of the package with a 4-entry cache. A formal
build whose cache is smaller than its bank, set in the package under
``ISM_BUILD_FORMAL``, would let them run on the package as it is. That is a
change to the RTL and has not been made.

No proof has been written for the queue frame state's reference count.
