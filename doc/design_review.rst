Design review
=============

The architecture was checked before any RTL was written by working concrete
cases through it: operations that meet on the same state, full queues, errors
and resets in mid-operation, and the budgets recomputed. Every case below broke
the plan as it then stood, and the design now carries the fix. Rows DR-1 to
DR-14 come from the first pass, rows R2-1 to R2-6 from a second reading of the
plan against the requirements, rows R3-1 to R3-5 from a review of the rule
that returns a copy's charges when it ends, made when the third invariant was
seen to fail with more than the commit margin of released scheduled pages
waiting for reclaim, and rows R5-1 to R5-6 from a review of the frame state
split into two parts and of the registers added between units, and rows R6-1 and R6-2 from
a review of the gap between a released frame's charge return and its count in the shared use, and
of the charges that a cut-through copy keeps after its cut. Nothing was simulated to find them, except row R4-1,
which a top-level test written from the specification found and which was
then worked through in the same way, and rows R7-1 to R7-12, which top-level
runs from the ports and registers found.

The rules behind the fixes are stated in the interface specification. The last
column names the test that shows the case, and reads "not yet covered" until
that test is in the suite and passes.

.. list-table::
   :header-rows: 1
   :widths: 6 30 9 25 22 8

   * - ID
     - Failing case
     - Severity
     - Fix
     - Test or run that must show it
     - Covered

   * - DR-1
     - A multicast frame's last walker returned the head page and then passed the chain to reclaim. A new frame took the head page at once, and its chain write landed there before reclaim read it, so reclaim went on along the new frame's chain and freed live pages.
     - Data corruption
     - The frame goes to reclaim whole, head included, and reclaim frees the head page last.
     - Top-level multicast test with a small reclaim share and immediate page reuse
     - ``test_top_review_staggered_multicast`` (small build, reclaim share at its reset value of 8)

   * - DR-2
     - A cut-through walker read the link entry of the writer's newest stored cell before the next cell had written it. It followed the stale pointer and sent data of another frame.
     - Data corruption
     - With ``k`` cells stored, a walker reads the data of cell ``i`` only when ``k > i`` and its link entry only when ``k > i + 1``.
     - Cut-through test with the walker one cell behind the writer and bank writes held off
     - ``test_top_review_cut_through_close_walker`` and ``test_top_cut_through`` (small build), and the egress unit test of the read rules

   * - DR-3
     - A cut-through frame lost its last copy to a flush, or ended early on an abort, so the writer held the last reference and nothing released the frame. A refused cut-through copy also gave its charges back twice.
     - Loss, wrong count
     - Whoever drops the reference count to zero releases the frame. A removed copy is marked in the write context. Charges are returned once per copy.
     - Flush and abort of cut-through frames in mid-write, with page and account totals checked afterwards
     - Abort: ``test_top_cut_through_abort`` with page totals checked. Refused cut-through copies and charges returned once: ``test_top_cut_through_refusal`` and ``test_top_charges_returned`` (small build, accounts back to zero). Flush: ``test_top_flush_cut_through_writer`` (small build, a cut-through copy flushed mid-write alone and beside another copy, the flushed copy charged no more, pages and accounts back to zero)

   * - DR-4
     - Eleven broadcast walkers finished on consecutive cycles. Their read-modify-writes of one reference count overlapped and one decrement was lost. Setting the abort flag could also overwrite the count.
     - Loss, hang
     - The frame state is split into a writer's part and a readers' part. Each part is written only by its own port, through a read-modify-write pipeline that forwards the updates of the same word, and the readers' part counts ended copies instead of decrementing a count that the writer also changes. The writer's port also sees the readers' decision of its own cycle, so exactly one of the two releases a frame.
     - Broadcast test with copies finishing on consecutive cycles, and a unit test of the frame state against a model of its ports
     - ``test_top_review_broadcast_back_to_back`` and ``test_top_broadcast``, and the frame-state unit tests ``one_entry_back_to_back`` and ``writer_end_meets_last_copy``

   * - DR-5
     - An ingress port at its limit on best-effort cells had its next scheduled cell refused, although the scheduled queue was within its reservation.
     - Scheduled loss
     - The ingress limit counts shared cells only. Reserved cells are exempt.
     - Overload acceptance test with scheduled and best-effort traffic from the same ingress port
     - ``test_top_ingress_limit`` (small build) and ``test_top_scheduled_under_overload`` (large build, ingress limits set)

   * - DR-6
     - A sweep ran while reclaim still held pages of an old frame whose head had been freed, and freed a live page. A frame that spanned an epoch flip had its later pages marked with the new epoch.
     - Data corruption
     - Pages carry their frame's epoch, and a frame stays counted until its head page, always its last, is freed.
     - Leak-sweep test under multicast traffic with slow reclaim and repeated sweeps
     - ``test_top_sweep_under_multicast`` and ``test_top_sweep_blocked`` (small build), and the audit unit's own test (``dv/unit/audit``)

   * - DR-7
     - A commit lowered a reservation under traffic. The running shared-use count was debited for cells that had been reserved, and it drifted.
     - Wrong count, scheduled loss
     - Shared use is recomputed from every queue's count and reservation by a pipelined adder tree.
     - Commit test that raises and lowers reservations under traffic and checks shared use against the model
     - ``test_top_commits_under_traffic`` (small build)

   * - DR-8
     - After a core reset alone in mid-frame, the MAC went on with the rest of the frame, and its next beat was taken as a first beat with a wrong ``tuser``.
     - Data corruption
     - The streams belong to the core reset domain, their peers are reset with it, and the specification says so.
     - Core reset in mid-traffic with the stream peers reset, and a frame in the first open cycle
     - ``test_top_core_reset``, ``test_top_core_reset_short_pulse`` and ``test_top_apb_reset``

   * - DR-9
     - After a reset, pages leaving the bump region had an undefined page state, so allocations were refused as double allocations, and the scrubber reported errors on link entries never written. A rebuild also pushed pages that were in the cache.
     - Loss, wrong count
     - A page leaving the bump region has its state written free and its link written null. The scrubber covers entries below the bump pointer only. A rebuild empties the cache first.
     - Tests from random memory contents with the scrubber running, and a free-list rebuild
     - ``test_top_scrub_random_state`` (small build), with the scrubber reading every cycle from random memory contents and across a core reset and no link error reported, and ``test_top_list_cut_rebuild`` (small build), which cuts and rebuilds a list three times with every page returned

   * - DR-10
     - 64-byte broadcast to 11 ports at line rate needed 4.6 enqueues per cycle against 1, which held ``tready`` low on every port. The statistics needed 11 counter updates per cycle.
     - Loss
     - An enqueue FIFO with a backlog mark above which best-effort copies are refused. A copy-entry pool with its own bump pointer that never sleeps. Per-queue counter deltas in flops.
     - Broadcast storm with scheduled traffic alongside, checking scheduled delivery and counter totals
     - Partly: ``test_top_storm_counters`` (broadcast storm on every port of the small build with scheduled traffic alongside, every scheduled frame delivered, every per-queue and per-port counter compared with the model), ``test_top_counter_read_racing``, ``test_top_backlog_storm`` and ``test_top_broadcast``. The 11-port storm of the large build is not run at the top level

   * - DR-11
     - The descriptor was read three times per copy, 1.26 reads per cycle at 64-byte line rate, all in the macros of the two awake banks.
     - Line rate missed
     - Copy entries carry length and stream ID, the descriptor is read once per frame, memories are interleaved by low index bits, and unicast store-and-forward frames skip the frame-state update.
     - 64-byte line-rate test on all ports with access counts per memory
     - ``test_top_line_rate_64`` counts data and link accesses per delivered cell. Accesses to the descriptor and copy memories are not counted

   * - DR-12
     - Gates opening on every port at once queued twelve descriptor reads and twelve first-cell reads, and the last port's first beat left about 26 cycles after its grant.
     - Latency target missed
     - The first-cell read is issued at the grant from the cached head page with top priority, and one dequeue per cycle spreads the grants.
     - Overload acceptance test with all gates opening together, latency measured per grant
     - ``test_top_first_beat_latency`` (small and large builds, all gates opening together)

   * - DR-13
     - At the 65-byte worst case with two banks awake, writes found no spare bank slot, steering left one bank only allocating and the other only freeing, and link traffic rose to 3 accesses per cell.
     - Line rate and link budget missed
     - Wake a bank on bandwidth pressure, prefer the bank with the fullest cache, keep two free lists per bank, and count link accesses by kind.
     - 65-byte line-rate test from two awake banks, and the idle-power test with link accesses per delivered cell
     - ``test_top_two_bank_line_rate_65`` and ``test_top_idle_power``, both builds, with link accesses per delivered cell counted by kind

   * - DR-14
     - Deciding every copy against the shared use of the same cycle took about 3.7 ns against a 2.35 ns clock.
     - Timing failure
     - Thresholds use the shared use of a fixed few cycles earlier, and only the per-queue compare and charge is a one-cycle loop.
     - Synthesis of the large build at 425 MHz, and the fairness test within 2%
     - ``test_top_best_effort_share`` (large build, within 0.11%). ``make synth`` runs, and the admission unit's own slack is in the README

   * - R2-1
     - Walkers A and B read one multicast frame. B finishes while A is past the second page, so A is now the only reader and starts freeing the pages after it. The first pages were not freed, so the release sends the whole frame to reclaim. One of the freed pages has meanwhile been given to another frame, and reclaim follows the chain into that frame and frees its live pages. A lone walker that frees some pages and then meets an uncorrectable link causes the same.
     - Data corruption
     - Whether a walker frees pages behind it is decided once at the grant. The walker hands the decision back with its finish, which records it in the frame state. Releasing such a frame frees only the head page, also after a link error, and the sweep recovers the rest.
     - Multicast test with staggered walkers and immediate page reuse, and a lone walker with an injected double-bit link error
     - ``test_top_review_staggered_multicast`` and ``test_top_review_link_error_walker``

   * - R2-2
     - A core reset returns a bank's bump pointer to 0 but leaves an old allocated mark in the page-state memory above it. A sweep that scans the whole bank frees that never-used page into the cache, and later the bump pointer offers the same page again, so two frames share it.
     - Data corruption
     - The sweep scans, in each bank, only indices below that bank's bump pointer.
     - Leak sweep after a core reset, from random page-state contents
     - ``test_top_sweep_after_reset`` (small build), and the audit unit's own test with stale page state above the bump pointer

   * - R2-3
     - One copy of a scheduled cut-through multicast frame is refused at its second cell. The refusal aborts the whole frame, so a copy whose queue still had most of its reservation free is sent truncated.
     - Scheduled loss
     - Each copy has its own aborted flag and final cell count. A refusal ends only that copy and the writer goes on for the others. Only an ingress error aborts the whole frame.
     - Cut-through multicast with one destination queue at its limit and one with room, the second copy must arrive whole
     - ``test_top_cut_through_refusal`` (small build)

   * - R2-4
     - A walker ends a long best-effort frame on an uncorrectable link and returns all its charges, but most of its pages stay allocated until a sweep. Best effort refills the returned charges with new pages, so pages that the reservations count on are gone. Scheduled cells within their reservation are then admitted but find no page, the write pipeline stalls and the MACs lose frames. Discarded and flushed frames open the same gap until reclaim catches up.
     - Scheduled loss
     - Every allocated page that is charged to no queue counts in the shared use until it is freed. The commit check keeps a margin of 512 pages for such pages of scheduled frames.
     - Uncorrectable link error in a long best-effort frame under congestion, then scheduled queues filled to their reservations, with the third invariant checked
     - ``test_top_uncorrectable_reservations`` (small build, 744 pages left behind three lone walkers, reservations and shared pool filling every page but the margin)

   * - R2-5
     - Under traffic, software commits a smaller shared pool and a larger reservation with the same total. The commit applies at once while best effort still holds the pages, so the scheduled queue admits cells within its new reservation that find no page.
     - Scheduled loss
     - A commit that lowers the shared pool is held pending until the shared use, recomputed with the new reservations, fits in the new pool. Meanwhile shared cells are admitted under the smaller of the two pool sizes.
     - Commit test that shrinks the pool and grows a reservation under best-effort congestion, checking the pending status and scheduled delivery
     - ``test_top_commits_under_traffic`` (small build)

   * - R2-6
     - A scheduled queue with overflow gets reserved cells from one ingress port and shared cells from another. The first frame leaves first, so by the count rule the shared cells are gone, but the second port's account is never debited. Each repeat adds to that port's account until its best-effort frames are always refused.
     - Loss, wrong count
     - Each copy records its ingress port and the number of cells it charged to that port's shared account, and returns exactly that number when it ends.
     - Interleaved frames from two ingress ports on one scheduled queue with overflow, checking that ``INGRESS_SHARED`` returns to 0
     - ``test_top_review_overflow_two_ports`` (small build): a 12-cell reservation filled from one port and overflowed from another, then interleaved frames from both ports, with ``INGRESS_SHARED`` of both ports at 0 after every round

   * - R3-1
     - A 256-cell cut-through frame goes to scheduled queue X and best-effort queue Y. Y is refused at cell 1 and stays queued charged for one cell. X ends and returns 256, so 255 pages are held by a copy that pays for one and are not in the shared use, and best effort can take pages that the reservations need.
     - Invariant broken, scheduled loss
     - A refused or aborted cut-through copy stays charged for every later cell of its frame that the writer stores, so every queued copy carries every stored page of the frame.
     - Cut-through frame with one copy refused early and the other ending first, shared pool full, third-invariant check on, accounts back to zero
     - ``test_top_refused_copy_charged`` (small build)

   * - R3-2
     - A flush removes the only copy of a cut-through frame while its writer is still active. The writer goes on allocating pages that no copy pays for.
     - Invariant broken
     - The writer stops allocating once every copy has ended, and the pages it wrote count in the shared use as uncharged until they are freed.
     - Flush of the last copy of a frame in mid-write with the shared pool full
     - ``test_top_flush_stops_writer`` (small build)

   * - R3-3
     - With charges held until reclaim, a walker finish and a flush of two copies of one frame in one cycle left the frame charged to nobody, because who releases is known only after the frame-state pipeline.
     - Wrong count
     - None needed: charges are returned when a copy ends, so the case does not arise.
     - Flush against a walker finish of the same frame
     - ``test_top_flush_against_grants`` and ``test_top_flush_beside_reader`` (small build)

   * - R3-4
     - With charges held until reclaim, a scheduled multicast frame's reservation stayed charged for 256 dependent reclaim reads, and the next scheduled frame to an empty queue was dropped with the shared pool full.
     - Scheduled loss
     - Charges are returned when a copy ends. A scheduled cell within its reservation is always admitted and, while more than the margin waits for reclaim, waits for reclaim's next free within a stated bound, which an assertion checks.
     - Overload acceptance test with multicast scheduled copies, and a flush of a scheduled queue holding well over the margin
     - ``test_top_multicast_under_overload`` (large build) and ``test_top_flush_reserved_queue`` (small build)

   * - R3-5
     - A lone walker stopped on an uncorrectable link and left 254 pages. The walker returned its charges, the queue refilled its reservation, and the pages stayed out until software started a sweep.
     - Invariant broken until a sweep
     - The stranded pages count in the shared use until they are freed, and with ``SWEEP_AUTO`` set a sweep starts by itself after a walk stops on an uncorrectable link.
     - Uncorrectable link under a lone walker with the shared pool full, sweep started by the block
     - ``test_top_automatic_sweep`` and ``test_top_broken_before_length`` (small build)

   * - R4-1
     - A commit moves a reservation of 6,000 cells off a full scheduled queue to an empty one and keeps ``SHARED_SIZE``. It lowers no pool size, so it applies at once, the 6,000 queued cells become shared use far above the pool, and free plus uncharged pages (2,192) fall below the unused reservations (6,000). The same move lets settings that a commit accepts run the copy pool dry.
     - Invariant broken, scheduled loss
     - A commit that lowers ``SHARED_SIZE`` or any reservation is held pending until the shared use, recomputed with the new reservations, fits in the new pool. Meanwhile each queue takes reserved cells only below the smaller of its old and new reservation.
     - Reservation moved off a full queue with the pool size kept, third invariant checked, then the moved queue filled
     - ``test_top_reservation_moved`` and ``test_top_copy_pool_kept`` (small build)

   * - R5-1
     - 65-byte cut-through frames on every port at line rate offer 0.42 a cycle each of enqueue, writer end, grant and finish (1.68), and a two-way multicast at the egress line rate offers 1.05, against one frame-state operation a cycle. Finishes wait, released frames reach the shared use late, and the backlog grows without limit. The line-rate tests sent unicast store-and-forward frames only, which never touch the frame state.
     - Line rate missed, reservation guarantee broken
     - The frame state is kept in a writer's part and a readers' part, each written at most once a cycle by its own port, and grants read both without writing. Each source's wait is bounded as the specification gives.
     - Line-rate tests with cut-through frames, with two-way and broadcast multicast, and with a flush running; the queue unit's saturated release case and the top-level release backlog test
     - ``test_top_line_rate_shared`` (large build: 65-byte cut-through on every port, two-way multicast, broadcast, and cut-through multicast with flushes), the queue unit's ``release_backlog_saturated`` case on the large build, and ``test_top_released_under_reclaim_backlog``

   * - R5-2
     - A flush removes the only copy of a cut-through frame and writes its ended count one cycle after the writer end writes ``writing`` 0 and reads the ended count from before the flush. Neither side releases, the frame's epoch never drains and every later sweep ends blocked. With write-through reads on both sides both release.
     - Pages lost, or double release
     - Each update reads the other part in the cycle it writes its own, decisions of earlier cycles are forwarded to both sides, and only the writer's side sees a same-cycle decision of the readers' side for the same entry.
     - Murphi model of the new frame-state pipeline, and a unit test of a writer end meeting a finish, a flush and a drop in the same and adjacent cycles
     - ``make model`` (``pipeline_frame_state`` and ``pipeline_frame_state_pair``, with the deliberate bugs ``no_bypass``, ``bypass_both_sides``, ``no_near_across`` and ``no_far_across`` caught), the frame-state unit case ``writer_end_meets_last_copy`` (a finish, a flush and a drop two cycles before to two cycles after the writer end), and ``test_top_flush_around_writer_end`` (small build)

   * - R5-3
     - A walker granted lone behind an active cut-through writer frees pages behind it and finishes when its copy is refused. The writer end later releases the whole frame, and reclaim follows links into pages that were already used again.
     - Data corruption
     - A lone walker's finish records that it was lone in the readers' part, and a writer end that releases such a frame frees the head page only.
     - Cut-through frame with a lone walker and its copy refused mid-frame, pages and chain checked after reuse
     - The frame-state unit case ``lone_finish_before_writer_end`` and ``test_top_refused_lone_walker`` (small build)

   * - R5-4
     - A frame released by its writer end leaves the readers' ended count at 1, and after a core reset it is undefined. The next two-copy frame on that head page sees one copy left at its first grant and frees pages that the other copy reads. Clearing the count at the enqueue would need more readers'-part writes than one a cycle.
     - Data corruption
     - No update relies on an earlier frame's or the reset's value in the readers' part. The enqueue reads the ended count as a base, and decisions use the difference.
     - Test from random initial memory state, and a head page reused by frames released by a writer end and then by a finish
     - The frame-state unit case ``head_reused_from_random_contents``, ``test_top_head_page_reuse`` (small build), and ``make model`` with the deliberate bugs ``init_without_base`` and ``no_written_flag``

   * - R5-5
     - The write path selects from an available set registered a cycle earlier and pops a page of bank 3 in the cycle in which the power manager starts draining it. The power manager sees bank 3 all free with nothing pending and shuts it down, so the page's data is lost and the page is handed out again after the wake.
     - Data corruption
     - The power manager announces a drain in the cycle it decides it and shows the bank draining from the next cycle. The allocator withdraws the bank's registered offer at the announcement, so a pop of the bank can only fall in the announcement cycle, and that page is in the bank's free count before the power manager first tests the bank for its shutdown. No pop has to be refused.
     - The corner case of a drain while a cut-through frame writes into the bank, with the drain started in the cycle of a pop
     - ``test_top_drain_at_pop`` (small build) and the allocator and power manager unit cases ``drain_start_pop`` of a pop in the cycle of a drain announcement

   * - R5-6
     - With both parts in single-port macros with no write mask, every copy takes every write, so the writer's part needs 2.85 accesses a cycle and the readers' part 3.09, against 2.
     - Line rate missed
     - Each part is kept in three copies of two-port register files, one for each port that reads it. Every copy takes every write of its part, and the read that a write into a word of several entries costs is the read that the writing port already makes in its own copy.
     - The line-rate tests of R5-1, with frame-state accesses counted per memory copy
     - ``test_top_line_rate_shared`` (accesses counted per memory copy) and the frame-state unit case ``macro_accesses``

   * - R6-1
     - A scheduled queue with a reservation of 8 sends an 8-cell cut-through frame. Its walker's finish waits behind eleven other walkers and a flush at the frame state's readers' port, and the frame is counted in the shared use long after its last beat. With the copy's charges held until the frame state takes that finish, the next 8-cell frame to the now empty queue is refused although the reservation is free. With the charges returned at the last beat, the count of the released pages missed the 16 cycles that the specification promised, because the readers' port alone can wait 20 cycles.
     - Scheduled loss, bound missed
     - Charges still return at the last beat. The specification derives the gap from that return to the count in the shared use from its own waits, ``NUM_PORTS + 9 + ⌈(NUM_PORTS + 2) / 2⌉`` cycles (28 in the large build), and shows that the commit margin covers the cells admitted in that time plus the overshoot. Each release carries its frame's cells, so no descriptor read follows the frame state, and the queue unit counts the releases of both frame-state ports in one cycle. The bound is asserted in the queue unit, in admission and end to end by the testbench.
     - The queue unit's burst of last finishes of distinct frames and the two-way cut-through multicast at line rate against the derived bound, and a top-level case in which twelve walkers and a flush end distinct frames together, with the reserved-page check on
     - The queue unit's ``test_queue_large_distinct_last_finish_burst``, ``test_top_line_rate_shared[multicast_65_cut_through]`` and ``test_top_release_burst_distinct_frames`` (large build)

   * - R6-2
     - A unicast scheduled cut-through copy of a 16,383-byte frame is flushed, or loses its walk to a double-bit link error, at cell 3 while the writer is at cell 5. The copy kept its charges until the writer end, about 5,600 cycles later, so a scheduled frame that fits the reservation of the now empty queue was refused meanwhile.
     - Scheduled loss
     - Admission returns every charge of a cut copy when the cut reaches it, within a time per source that the specification gives (7 cycles after a copy-pool drop, ``NUM_PORTS + 9`` after a flush removal, ``NUM_PORTS + 10 + ⌈(NUM_PORTS + 2) / 2⌉`` after a walker's finish). Only a cut that reaches admission after the frame's last cell was decided returns at the writer end. Pages that no copy pays for from then on count in the shared use from the cut.
     - A flush of a scheduled queue during a long cut-through write followed by a scheduled frame within the reservation, the same after a double-bit error ends the walk, and a multicast cut-through frame with one copy cut and one delivered, every account exact
     - ``test_top_cut_copy_flush_reservation``, ``test_top_cut_copy_link_error_reservation`` and ``test_top_cut_copy_multicast_exact`` (large build), and the admission and queue unit cases ``flush_cuts``, ``cuts_back_to_back``, ``cut_meets_frame_end``, ``walker_cut_meets_writer_end`` and ``flush_meets_writer_end``

   * - R7-1
     - A cut-through frame to every port, whose copy on one port is refused at cell 10 while the writer runs, is granted last on that port. The grant took the cut flag from the copy record, which the refusal reaches only after the grant, so the frame state answered lone. The walker freed cells 1 to 9, the frame was released with its head alone, and cells 10 to 12 stayed allocated outside every account.
     - Page leak
     - In the cycle after a shared grant the queue unit marks the grant cut when the writer state, the writer end it holds or the writer-end notice shows the copy refused, so the frame state never answers lone for a copy cut by admission.
     - A multicast cut-through frame whose copies are refused at different cells, the later-refused copy sent first and the other granted while the writer runs
     - ``test_top_refused_copy_granted_last`` (small build) and the queue unit case ``refused_copy_granted_last``

   * - R7-2
     - A lone frame's last beat waits on ``i_tx_tready`` while two short frames are granted on the same port. The stream counted a frame as done when its last beat entered the output register, so a third walk started with the first one's one-bit tag and took that frame's charge return as its own. ``UNCHARGED_PAGES`` and ``SHARED_USE`` stayed one page high.
     - Accounts wrong for good
     - The stream counts a frame until its last beat is taken, so at most two frames owe a return and the tag names each. The walker asserts one charge return per walk.
     - Three lone frames on one port with the first one's last beat held
     - ``test_top_held_last_beat_returns`` (small build) and the egress unit case ``held_return_behind_last_beat``

   * - R7-3
     - After a walk stops on a broken link, the automatic sweep flips the epoch while the frame's writer still stores. The next page was marked with the new epoch and survived the sweep, in ``UNCHARGED_PAGES`` and ``SHARED_USE``.
     - Pages lost until a later sweep
     - Every page is marked with its frame's epoch from the write context, and the sweep also waits until no writer of the old epoch is active, within ``SWEEP_TIMEOUT``.
     - Twenty broken lone cut-through frames at paced ingress rates with the automatic sweep on
     - ``test_top_automatic_sweep_late_pages`` (small build) and the unit cases ``epoch_flips`` and ``sweep_writer_hold``

   * - R7-4
     - A scheduled cut-through copy from a slow ingress is granted at an idle port. Its head cell waited for the placement and chain write of the next cell, so the first beat left 26 to 139 cycles after the grant.
     - Scheduled latency limit missed
     - Beats 0 to 6 of a stored cell that comes before the writer's last cell leave without waiting for the next cell's commit, because they cannot end the frame. A cell's last beat still waits for the next commit or the frame's end.
     - A scheduled cut-through frame from ingress rates of 10% to 60%, granted at an idle port
     - ``test_top_cut_first_beat_slow_writer`` (small build) and the egress unit case ``cut_through_first_beat``

   * - R7-5
     - A 12-cell cut-through copy with no other copy is refused at cell 4. The writer stored no further cell, but admission charged the held copy for all 12, so ``DEPTH`` and ``SHARED_USE`` read 108 against 100 stored pages.
     - Shared use too high
     - A held copy is charged only for the cells that another copy admits, which are the cells the writer stores.
     - The reported case with exact decisions
     - ``test_top_refused_cut_through_stored_cells`` (small build) and the admission unit case ``refused_cut_through_stored``

   * - R7-6
     - A commit lowers a port's maximum length while a cut-through frame is written. The bound export showed the new maximum, while the writer applied it only from a later cell, so a longer frame was sent under the bound.
     - Gate window overrun
     - The ingress holds each frame to the maximum in force at its first beat, lowered by later commits and never raised, and the queue exports that first maximum for a bound head, or the final length once the writer end is taken.
     - Slow cut-through frames with commits that lower and raise the maximum mid-frame, granted while the writer runs
     - ``test_top_bound_after_max_length_commit`` (small build)

   * - R7-7
     - For up to 6 cycles after a grant, the export showed an exact length of 16,383 bytes with the bound flag low while the next copy loaded.
     - Wrong exact length
     - While the next copy loads, the export shows the granted copy from the head cache with its own bound flag.
     - Every export value checked at every edge around grants
     - ``test_top_export_after_grant`` (small build)

   * - R7-8
     - With every page free, a frame starting on every port at once empties the awake banks' caches for a cycle. ``STALL_CYCLES`` counted it, ``PAGE_STALL`` was set and a bank was woken.
     - False error, needless wake
     - Each allocator bank keeps a registered flag of a nonzero free count. The stall counter, the interrupt and the page wake take a stall only while no awake, non-draining bank holds a free page.
     - Frames on every port at once after resets, then light bursts, with light sleep on and off
     - ``test_top_page_stall_free`` (large build) and the allocator and power unit cases

   * - R7-9
     - With the scrubber at interval 1, banks drain and shut down. A scrubber read, raised a cycle ahead for any bank that was not shut down, was pending in the cycle its bank shut down.
     - Garbage read used
     - The scrubber reads only awake, non-draining banks and drops a raised read when its bank starts to drain. A link bank counts a raised scrubber read as busy and grants nothing while it is not awake.
     - Banks drained, shut down and woken again under the scrubber at interval 1
     - ``test_top_scrub_power`` (small build) and the link unit case ``scrub_drain_shutdown``

   * - R7-10
     - A core reset shorter than a cycle, or of 2 to 7 cycles, while frames are released. Assertions compared totals that the reset cleared with values from before it.
     - False assertion failure
     - Every check that looks back before its first edge waits until its look-back is past the reset, by a count of edges since reset in its module.
     - Resets of every such length in mid-traffic, with reads in the first open cycle
     - ``test_top_core_reset_releasing_frames`` (small build) and the admission unit case ``uncharged_reset``

   * - R7-11
     - ``i_presetn`` falls within the setup window of the ``i_pclk`` edge that launches a write. The request bit and the address and data bits of the APB slave could take the reset at different edges, so the core could perform a write with a mixed address and data.
     - Register write torn
     - The APB reset synchronizer passes the assertion through one clocked stage, so the slave is in reset from the second ``i_pclk`` edge after the input falls, and an access launched at the first edge is launched whole. ``o_pready`` still closes at once.
     - APB resets at every phase of a write and 1 ps around every edge, at four clock ratios
     - The register unit case ``apb_reset_at_launch``. ``test_top_apb_reset_write`` checks whole-or-nothing writes, but no zero-delay simulation can tear one

   * - R7-12
     - A register-to-register path through two units gets 70% of the period in each unit layout, because each unit port is given 30% outside, so up to 140% of the period passes both layouts, and the wire between the units is timed by neither. ``make synth`` of the whole block misses on such a path.
     - Block timing not signed off
     - No budget change. The routed units are timed together under the top level at both corners, with the units' clock trees balanced by latency and no wire delay between units.
     - A timing run that covers the paths between units
     - ``make pnr-assembled``, which misses setup at WC on five paths between units (worst -299.5 ps) and through the unbuffered bank wrapper, so the fault stands
