Formal proofs
=============

The page allocator is checked with SymbiYosys on the formal build (2 ports,
2 classes, 4 banks of 8 pages, 32 pages in all, selected by
``ISM_BUILD_FORMAL``). You run the passing tasks with ``make -C formal all``,
which fails unless every task ends in PASS. Work folders and logs are placed
in ``build/formal/``. Yosys reads the sources with ``read_slang``, which defines
``SYNTHESIS``, so the RTL's own assertions are not read by the prover. They use
``|->`` and ``$onehot0``, which ``read_slang`` refuses.

Allocator harness
-----------------

``formal/ism_alloc_formal.sv`` instantiates ``ism_alloc`` with its four banks
and builds the environment from free inputs, so that the same module can be
driven by a random testbench in simulation. The harness keeps one shadow bit
per page, set when a page is popped and cleared when its free is accepted. It
also keeps a copy of each bank's two free lists as an array, head first,
moved by the bank's own push and pop decisions, and reads the bank's cache,
push FIFO, bump pointer and list registers through the hierarchy.

The environment is assumed to behave as follows:

* a reset is applied in the first cycle, and may be applied again at any time,
* a pop is made only from a bank that shows ``o_alloc_available``,
* a free source presents only live pages, at any time and on any of the three
  sources, and a page is presented on at most one source in a cycle,
* the link memory answers each list read exactly ``LINK_READ_LATENCY`` cycles
  after its grant and grants list accesses in any pattern,
* chain writes change the link entries of live pages only, at any time,
* no link read is uncorrectable, so no list is cut,
* every bank stays awake, and ``i_bank_draining`` is free.

The top level ties the banks awake, so bank sleep is not checked.

Properties
----------

==================== ==================================================================
Assertion            Meaning
==================== ==================================================================
``a_pop_not_live``   A popped page is never live, so no page is handed out twice.
``a_total``          ``o_free_count`` equals 32 minus the number of live pages.
``a_bank_total``     Each bank's free count equals 8 minus its live pages.
``a_free_not_live``  No page held in a bank's bump region, cache, push FIFO, list,
                     pending list pop or the free stage is live.
``a_distinct``       No index is held in two of those places at once.
``a_all_held``       Every page is either live or held somewhere in its bank.
``a_bank_held``      The bank free count equals the number of pages it holds.
``a_links``          The link entries join the list copy in order.
``a_read_aligned``   A list read in flight carries the next pointer of its list head.
``a_bank_shape``     Cache, FIFO and list pointers, levels and the pop pipeline agree.
``a_bank_no_loss``   No page is counted as lost.
==================== ==================================================================

Requirement (1), free plus allocated pages equal to the total, is
``a_total`` with ``a_bank_total``. Requirement (2), no page on a free list and
in a live chain at once, is ``a_free_not_live`` with ``a_pop_not_live``.
``a_distinct`` and ``a_all_held`` state that nothing is duplicated or lost.
The same properties are written as concurrent assertions in the harness for
the simulator, outside ``FORMAL``. They pass the slang elaboration check but
have not been run in simulation.

Results
-------

==================== =========== ================ =========== ================================
Make target          Engine      Depth            Run time    Result
==================== =========== ================ =========== ================================
``alloc_bmc``        abc bmc3    9 cycles         133 s       PASS, bounded
``alloc_cover``      smtbmc      14 cycles        14 s        PASS, pop, free and full cache
                     yices                                    reached
``alloc_induction``  smtbmc      k = 1, bank 0    over 5 min  undecided, open
                     yices
``alloc_cover_deep`` smtbmc      40 cycles        over 5 min  undecided, open
                     yices
==================== =========== ================ =========== ================================

The run times were measured with ``make -C formal all`` on one proof at a
time. The requirement asks for an unbounded proof at 4 banks and 32 pages, and
that is not met. The bounded proof holds for 9 cycles after reset, which is
too short to reach the free lists. A bank hands out its bump region first and
pushes frees to a list only once its cache is full, and the cover task shows
that the cache fills no earlier than cycle 12. So the bounded proof covers the
bump region, the cache and the free stage, and it does not cover the push
FIFO, list pushes, list pops or link reads.

Open work
---------

``make -C formal open`` runs the two tasks that do not finish.

``alloc_induction`` proves bank 0 by 1-induction with every assertion above
except ``a_total``, which in this run depends on the other banks. With the
structure and link assertions alone the induction answers in seconds. Adding
``a_free_not_live`` makes yices run for more than five minutes without an
answer, and boolector gave none in two and a half minutes. An earlier form
that walked the lists through the link array instead of the list copy stalled
the same way with yices and bitwuzla, and abc pdr on bank 0 did not converge
in four minutes.

``alloc_cover_deep`` looks for traces that queue a free in the push FIFO,
push it to a list, pop a list and take a link response. It had reached cycle
17 without a trace after five minutes.

No assertion has failed on the RTL, so no design finding is open. To see that
the harness can fail, a copy of ``ism_alloc_bank`` with bit 0 of the bump
index cleared (a deliberate test bug, never applied to the RTL) was run through
an earlier 8-cycle form of ``alloc_bmc``, and ``a_pop_not_live`` failed at step
3.
