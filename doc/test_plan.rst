Top-level test plan
===================

The top-level tests drive ``ism_top`` through the wrapper ``ism_tb_top``, which
gives every switch port its own named stream signals for cocotbext-axi. Each
ingress port has an ``AxiStreamSource`` and each egress port an
``AxiStreamSink`` with a pause generator for backpressure. The register port
has a cocotbext-apb master. A scheduler stand-in drives ``i_deq_valid`` and
``i_deq_class`` by class, with a gate timetable, optional line-rate pacing and
a limit on grants outstanding per port.

A reference model in ``dv/model`` takes every ingress beat that a monitor sees
taken and every grant that the scheduler sees, in that order. From the
specification alone it predicts the discards, the cut-through choice, the
admission of each copy and every egress frame byte for byte with its
``tuser``. Each egress frame is matched against the oldest copy of each
ingress port on the granted queue, so any interleaving of ingress ports is
accepted and the order of one ingress port is enforced. The export seen at the
grant (``o_q_head_length`` and ``o_q_head_bound``) is checked against the
frame that left.
The export tests also sample the export of every queue at every edge and
check each value against the frames that later leave that queue. This
checker runs only in those tests, because it does not follow flushes and has
not been run under the other tests.

A checker module bound into ``ism_top`` checks these in every cycle:

* ``free_count`` plus the pages allocated since the reset equals
  ``NUM_PAGES``,
* no page is allocated while live, freed while free or freed twice in a
  cycle, and no data write or walker read touches a free page,
* the ports are closed during a core reset and up to edge 18 after it, and
  ``o_rx_tready`` is high at edge 20,
* an offered egress beat stays unchanged until it is taken,
* every grant is handed to its walker (``walk_valid``) within 2 cycles, and
  no ``walk_valid`` comes without a grant,
* in a test that sets reservations, ``NUM_PAGES`` minus the stored cells of
  the frames with a queued copy is at least the reserved pages not yet used,
  the sum of ``R − min(Q, R)``. This is the form of the third invariant that
  the specification gives for a testbench. The testbench takes both sums from
  the model and hands them to the checker whenever the model's accounts
  change, with no hold-off,
* every released frame is in ``U`` within the released-frame bound ``G`` of
  the specification (28 cycles in the large build, 19 in the small) after
  the last charge return of its copies reaches admission. The checker takes
  the head of each charge return from the walker's current or previous walk
  (by the stream's tag), from the dropped copy or from the flush removal,
  stands in the writer end's notice for the charges a writer end returns,
  and takes a frame as in ``U`` three cycles after the queue unit's count,
  which admission asserts. A frame released with its head page alone after
  a lone walker is checked from the later of its last charge return and the
  walker's finish, as the specification gives. A copy can return its
  charges after its frame is counted, which closes no gap, so each count is
  judged 1,024 cycles later, and the counts of the last 1,024 cycles of a
  run are not judged. At the end of a run the
  checker prints the worst gap, the number of frames, how late the request
  of a whole frame came after its last charge return, and the worst gap of a
  head page released alone counted from the charge return.

The checker also keeps the access counters that the rate tests read: data
writes in total and per bank, walker reads per port, link accesses by kind,
awake banks and stall cycles.

The power tests add a bank monitor in Python (``dv/tb/power.py``) that checks
these at every edge from the first open edge on:

* no page is allocated (``alloc_valid``, ``alloc_bank``) in a bank that is
  shut down, waking or draining,
* no data write (``bank_write_page``), walker read taken (``read_valid`` with
  ``read_ready``, ``read_page``) or link access (``link_access_valid``)
  reaches a bank that is shut down or waking,
* the set bits of ``bank_awake`` never fall below the active minimum awake
  count, and ``bank_waking`` and ``bank_draining`` lie within ``bank_awake``
  and never overlap,
* a bank shuts down only after it has drained and when no page of it is
  allocated. The monitor counts the live pages of each bank from the
  allocations and the frees it sees.

While a commit of power settings is applied, the monitor holds the lower of
the old and new minimum awake count.

Running the tests
-----------------

You run the suite with ``make test`` or ``python3 -m pytest dv/tests``. Each
test file builds ``ism_tb_top`` once per build through the shared runner, so
the small and the large image are each compiled once per session. Every test
has a fixed seed derived from its module and test name, and a cycle watchdog
that fails it when it hangs. Under Verilator every register and memory starts
from a random value. The testbench holds assertions off until the first core
reset and turns them on when that reset is released.

Tests
-----

.. list-table::
   :header-rows: 1
   :widths: 22 42 14 10 12

   * - Test
     - What it checks
     - Review rows
     - Builds
     - Seed
   * - ``test_top_smoke``
     - Unicast frames of every length from 1 to 200 bytes back to back, then
       gapped frames up to 16,383 bytes, with random egress backpressure.
     - none
     - small
     - 248859
   * - ``test_top_random_mix``
     - 240 frames on the small build and 180 on the large, unicast and
       multicast, store-and-forward and cut-through, green and yellow, with
       random ``tuser`` on later beats, ingress gaps, egress backpressure and
       random requests, some on empty queues.
     - DR-1 (partly)
     - small, large
     - 592197
   * - ``test_top_ingress_discards``
     - ``tkeep`` gaps, over-length frames and error bits, store-and-forward
       and cut-through, and empty port maps. Nothing of a discarded frame
       leaves, and ``free_count`` returns to ``NUM_PAGES``.
     - DR-3 (abort part)
     - small
     - 44902
   * - ``test_top_jumbo``
     - Frames of about 16,383 bytes held on their own queues until the
       allocations reach every awake bank, then sent.
     - none
     - small
     - 912913
   * - ``test_top_cut_through``
     - Cut-through frames from slow writers with an eager scheduler, so the
       walker follows the writer closely. At least one grant must see the
       bound flag.
     - DR-2 (partly)
     - small
     - 608161
   * - ``test_top_cut_through_abort``
     - Cut-through frames ended by an error bit, a ``tkeep`` gap after the
       first cell or over-length. Each copy leaves with the cells stored
       before the bad cell and ``abort`` on its last beat.
     - DR-3 (abort part)
     - small
     - 378511
   * - ``test_top_broadcast``
     - Broadcast frames of 1 to 9,000 bytes, with every port released in one
       cycle, so the copies start and finish on consecutive cycles. The grants
       must come on consecutive cycles and all pages must return.
     - DR-4
     - small, large
     - 629765
   * - ``test_top_line_rate_64``
     - Line-rate sources with 64-byte frames on every port, grants paced at
       line rate, ``i_tx_tready`` high. No MAC FIFO overflow, the cell rate
       each way, one data write per stored cell, one data read per cell sent
       on each port, at most 2 link accesses per delivered cell.
     - DR-11
     - small, large
     - 802505
   * - ``test_top_line_rate_65``
     - As above with 65-byte frames, target 0.830 cells per cycle each way.
     - DR-13 (partly)
     - large
     - 469535
   * - ``test_top_line_rate_shared[cut_through_65]``
     - 65-byte cut-through frames at line rate on every port, each to its
       own egress port, grants paced at line rate and ``i_tx_tready`` high.
       The rates are taken over 12,000 cycles after 1,500 cycles of
       warm-up, which keeps each case of this test within about 4 minutes.
       Every case checks that no MAC FIFO overflows, that every frame
       leaves as the model predicts, the cell rate each way against the
       requirement scaled to the sending ports and the copies delivered, one
       data write per stored cell, one data read per cell sent on each port,
       and at most 2 link accesses per delivered cell. It counts the reads
       and writes of each copy of the frame state on
       ``u_queue.u_frame_state.access_read`` and ``access_write``, and fails
       while these nets are missing. With the frame state of one update a
       cycle: 0.500 cells per cycle each way against 0.830, 1,847 frames
       lost, and 1.000 frame-state operations per cycle taken of the 1.661
       offered. With the frame state of three ports: 0.832 in and 0.831 out,
       1.662 operations per cycle, 3.32 reads and 3.74 writes per cycle over
       the six copies, and 1.058 link accesses per delivered cell.
     - DR-11 (partly)
     - large
     - 194681
   * - ``test_top_line_rate_shared[multicast_64]``
     - 64-byte store-and-forward frames to two egress ports each from 6
       ports at line rate, the pairs drawn afresh every round so that each
       egress port is offered its line rate. With the frame state of one
       update a cycle: 0.211 cells per cycle in (target 0.210) and 0.395 out
       (target 0.420), 1.000 frame-state operations per cycle taken of the
       1.050 offered. With the frame state of three ports: 0.420 out and
       1.051 operations per cycle.
     - DR-11 (partly)
     - large
     - 911752
   * - ``test_top_line_rate_shared[multicast_65_cut_through]``
     - As above with 65-byte cut-through frames. With the frame state of
       one update a cycle: 0.351 cells per cycle in (target 0.415) and 0.646
       out (target 0.830), 232 frames lost. With the frame state of three
       ports and the release count read from the descriptor, the design's
       assertion on the release count bound failed (14 cycles against 13)
       near cycle 2,011. With each release carrying its cells: 0.416 in and
       0.830 out, every frame in ``U`` within 14 cycles of its last charge
       return over the 2,604 frames judged, against the bound of 28.
     - DR-11 (partly)
     - large
     - 792943
   * - ``test_top_line_rate_shared[broadcast_64]``
     - 64-byte store-and-forward broadcast frames from one port at line
       rate, so that every egress port is offered its line rate. Measured
       with either frame state: 0.420 cells per cycle out (target 0.420) and
       0.875 frame-state operations per cycle.
     - DR-11 (partly)
     - large
     - 290138
   * - ``test_top_line_rate_shared[broadcast_65_cut_through]``
     - As above with 65-byte cut-through frames. Measured with either frame
       state: 0.831 cells per cycle out (target 0.830) and 0.900 frame-state
       operations per cycle.
     - DR-11 (partly)
     - large
     - 105262
   * - ``test_top_line_rate_shared[flush_mix]``
     - 65-byte cut-through frames from 6 ports at line rate, each round
       split into unicast, two-, three- and four-port groups that name every
       egress port once. Queue (0, 3) is held and takes about half of port
       0's copies, all of them multicast, and it is flushed every 600 cycles
       of the window. Each flush must remove a count that the model allows,
       and ``FLUSHED`` must equal the copies removed. The rates are taken
       outside the flushes, in which grants may keep only one cycle in three.
       With the frame state of one update a cycle, the fifth flush removed 9
       copies where the model allows 10 or 11. In a run of the same traffic
       with a status read before each flush, the copy left behind had
       reached the model 65 cycles before the flush's register access, so
       it reached the design's queue more than the model's 64 cycles after
       its first cell. With the frame state of three ports: 17 flushes
       removed 184 copies, 0.417 cells per cycle in and 0.803 out outside
       the flushes (targets 0.415 and 0.801), 0.726 out during them, and
       1.228 frame-state operations per cycle.
     - DR-11 (partly)
     - large
     - 366924
   * - ``test_top_first_beat_latency``
     - Three scheduled frames per port, then the class 7 gate opens on every
       port in one cycle, with best-effort traffic behind it in two of four
       rounds. Grants must come on consecutive cycles from the opening, and
       each first beat within 20 cycles of its grant.
     - DR-12 (partly)
     - small, large
     - 549246
   * - ``test_top_core_reset``
     - Core resets of 3 to 16 cycles in mid-traffic with the stream peers
       reset. A frame offered from the first cycle after the release is taken
       at edge 19 or 20, and no old data leaves afterwards.
     - DR-8
     - small
     - 18391
   * - ``test_top_core_reset_short_pulse``
     - As above with core resets of 1 and 2 cycles.
     - DR-8
     - small
     - 84461
   * - ``test_top_core_reset_releasing_frames``
     - Core resets while short unicast and multicast frames are sent and
       released: a pulse between two rising edges, then 2 to 7 cycles, then
       a pulse again. The first register reads after each reset must find
       every page free and every account at zero, no assertion may fail, and
       the traffic after the last reset is checked by the model.
     - none
     - small
     - 299670
   * - ``test_top_apb_reset``
     - APB resets alone in mid-traffic. The datapath and ``o_irq`` carry on,
       and later accesses complete.
     - none
     - small
     - 58420
   * - ``test_top_apb_access_after_reset``
     - An access whose setup phase is in the first ``i_pclk`` cycle after
       ``i_presetn`` rises completes.
     - none
     - small
     - 415920
   * - ``test_top_apb_reset_write``
     - APB resets around every phase of a write at four ``i_pclk`` periods
       (a quarter, a third, once and four times the core clock's). Writes to
       ``RESERVATION`` of the last queue, ``IRQ_ENABLE`` and
       ``SWEEP_TIMEOUT`` each follow a write of the inverted data to the RW
       register whose address differs most, and in half the cases a write to
       the unmapped inverted address. ``i_presetn`` falls in the setup
       phase, 1 ps and an eighth of a period before and after the launch edge
       and later edges, and 1 ps around the completing edge, for half a cycle
       or three cycles. A read in the first cycle after the release must
       complete with the old or the new value, and every RW register must then
       hold its known value, the target old or new whole. A zero-delay
       simulation cannot make flops resolve apart, so this test cannot show a
       write torn by a reset that meets the launch edge.
     - none
     - small
     - fixed per test
   * - ``test_top_power_up_state``
     - Traffic after the power-up reset from a random start state, with the
       closed-port check active from the first edge of that reset.
     - DR-9 (partly)
     - small
     - 1, 2, 3
   * - ``test_top_register_errors``
     - Unaligned addresses, the first entry past the build's count of each
       block, and the first, the last and one drawn word of every run of
       unmapped addresses, read and written, and accesses during core reset,
       end with ``PSLVERR`` in the first access cycle, read zero, and leave
       ``o_irq`` low. Every writable register still holds its reset value
       after the failed writes.
     - none
     - small
     - 689205
   * - ``test_top_register_reset_values``
     - Every mapped word reads its reset value with no error and within the
       wait-state limit. Bank residency counters and ``BANK_LIGHT_SLEEP`` move
       on an idle block and are checked against the cycles since the release.
     - none
     - small, large
     - fixed per test
   * - ``test_top_register_access``
     - Six cases. ``access_types``: RW read back with reserved bits zero, RO
       writes ignored, WO reads zero also after a write of every bit that
       starts nothing, W1C through ``IRQ_SET``, WC on a 48-bit
       bank counter, also cleared whole by a write with one strobe, every
       other bank counter cleared by its low word and not by its high word,
       and on ``RX_NO_DESTINATION``, cleared only in the strobed byte lanes.
       ``byte_lanes``: all 16 ``PSTRB`` patterns, clear and command bits in
       an unstrobed lane, and all eight ``PPROT`` values.
       ``commit_checks``: a commit within 256 cycles, each refusal reason
       alone, ``APPLIED``, the commit interrupts, and ``o_irq`` within 4
       cycles of ``IRQ_SET``, ``IRQ_ENABLE`` and a clear. ``commit_pending``:
       a commit that lowers ``SHARED_SIZE`` below a held queue stays pending,
       shadow writes end with ``PSLVERR``, ``APPLY`` is refused busy,
       ``CANCEL`` drops it, and it applies once the queue drains.
       ``apb_reset_mid_access`` and ``core_reset_mid_access``: a reset of one
       domain in each cycle of an access, then an access from the first cycle
       after the reset.
     - none
     - small
     - fixed per test
   * - ``test_sw_header``
     - Offsets, strides, field masks and shifts and the reset values of the C
       header against the register tables of the interface specification,
       for both builds. No simulator.
     - none
     - large, small
     - none
   * - ``test_top_red_frames``
     - Red frames (colour 2 and 3) are refused at their first cell for every
       copy, among green and yellow ones.
     - none
     - small
     - 693848
   * - ``test_top_yellow_frames``
     - One held best-effort queue in a pool of 1,024 pages filled with
       yellow frames to a quarter of the free pool, then with green frames to
       all of it, then yellow frames again, which are all refused. ``DEPTH``
       is compared with the model while the queue is held.
     - none
     - small
     - 991154
   * - ``test_top_ingress_limit``
     - Best effort from one ingress port past its ingress limit of 100
       cells, best effort from another port, then scheduled frames from the
       limited port within a reservation of 96 cells, all sent, and above
       it, refused by the limit. The accounts are compared with the model.
     - DR-5
     - small
     - 957297
   * - ``test_top_cut_through_refusal``
     - Cut-through frames of 10 cells to a scheduled queue with 4 reserved
       cells and no overflow and to one with 64. The first copy is cut with
       ``abort`` after 4 cells and is charged for every cell of its frame
       until it is sent, so ``DEPTH`` must read the model's value, all 10
       cells. The later copies to that queue are refused at their first
       cell, and the other copies are sent whole.
     - DR-3 (charges), R2-3 (partly), R3-1
     - small
     - 948218
   * - ``test_top_refused_cut_through_stored_cells``
     - A 12-cell cut-through frame to one best-effort queue that holds 96
       one-cell frames, with ``SHARED_SIZE`` 200 and alpha 1, one cell every
       128 cycles. The lone copy is refused at cell 4 and no later cell is
       stored, so ``DEPTH`` and ``SHARED_USE`` must read 100 and
       ``INGRESS_SHARED`` the 4 stored cells while the copy waits.
     - DR-3 (charges)
     - small
     - 383412
   * - ``test_top_charges_returned``
     - Random unicast, multicast and cut-through frames of every class and
       colour, some with the error bit, with reservations, a pool of 1,536
       pages and one ingress limit. The accounts are compared with the model
       while every port is held, and ``SHARED_USE``, ``RESERVED_USE``,
       ``UNCHARGED_PAGES``, every ``DEPTH`` and every ``INGRESS_SHARED`` read
       zero once idle.
     - DR-3 (charges)
     - small
     - 112671
   * - ``test_top_discard_mid_frame``
     - A 40-cell frame with the error bit on its last beat, and 40-cell frames
       whose only copy the ingress limit refuses at cell 20. Every page comes
       back, the frame-level page check holds each cycle, and the accounts
       read zero.
     - none
     - small
     - 224093
   * - ``test_top_backlog_storm``
     - One-cell broadcast frames from every port at once with a scheduled
       stream alongside. Best-effort copies are refused for backlog, no
       scheduled frame is lost, and the ``DROP_BACKLOG`` total lies between
       the model's sure refusals and those plus its open ones.
     - DR-10
     - small
     - 282374
   * - ``test_top_storm_counters``
     - A storm of one-cell broadcast frames from every port, with the
       best-effort queues held by their gates, scheduled frames within their
       reservations and red broadcasts alongside, then per port a ``tkeep``
       gap, an error bit and an empty port map, an over-length frame and an
       aborted cut-through frame. Threshold refusals of a scheduled class
       without overflow and ingress-limit refusals follow on held ports, and
       a peak cleared while its queue is held must read the depth that
       stays. After 512 quiet cycles every per-queue counter, ``DEPTH``,
       every per-port counter and ``INGRESS_SHARED`` is read and compared
       with the counter model. Every counter is then cleared by a write to
       its low word and must read zero.
     - DR-10
     - small
     - fixed per test
   * - ``test_top_counter_read_racing``
     - One-byte frames from two ports, red except one in 16, give one queue
       a decision in nearly every cycle while its ``DROP_CELLS``,
       ``DROP_RED`` and ``ADMIT_CELLS`` are read 120 times in turn, low word
       then high word. No value may go back, and each must lie between the
       events the model saw for sure 544 cycles before the read began and
       all those it saw by the read's end. The counters of that queue and of
       every port are compared once idle.
     - DR-10
     - small
     - fixed per test
   * - ``test_top_commits_under_traffic``
     - Commits that add, raise and lower reservations and shrink and grow
       the pool under congested best effort and a scheduled stream, with the
       accounts compared with the model after each. A commit that lowers the
       pool below its use stays pending, blocks shadow writes, refuses a
       second ``APPLY`` with ``R_BUSY``, is cancelled, committed again and
       applies once the queues drain. No scheduled frame is lost.
     - DR-7, R2-5
     - small
     - 685433
   * - ``test_top_scheduled_under_overload``
     - The acceptance test of scheduled streams under overload: every port at
       line rate for 20,000 cycles, best effort onto a quarter of the ports
       (four to one), scheduled class 7 frames from the same ingress ports
       with 192 reserved cells a queue, ingress limits of 160 cells that best
       effort reaches on every port, and the class 7 gate opening on every
       port in the same cycle every 1,000 cycles. The pool is committed to
       2,048 pages so that best effort reaches its thresholds early in the
       run. No scheduled frame is lost, and every scheduled first beat at an
       idle port comes within 20 cycles of its grant.
     - DR-5, DR-12, DR-14
     - large
     - 408725
   * - ``test_top_best_effort_share``
     - One, two, four and eight congested best-effort queues, each fed with
       one-cell frames and drained slowly, for green (alpha 1) and yellow
       (alpha 1/4) frames, in a pool committed to 2,048 pages. Each queue's
       ``DEPTH`` averaged over 5,000 cycles after settling must be within 2%
       of ``alpha × S / (1 + N × alpha)``.
     - DR-14
     - large
     - 362218
   * - ``test_top_review_staggered_multicast``
     - Multicast frames to a slow and a fast port, the slow copy granted
       before, with and after the fast one, with pages reused at once by other
       ports. The pages each walker frees are checked against the rule that a
       walker frees pages behind it only when it was the last copy at its
       grant.
     - DR-1, R2-1
     - small
     - 330540
   * - ``test_top_review_cut_through_close_walker``
     - Slow cut-through writers with an eager scheduler while the other ports
       load the write pipeline. Every walker read must find its page written.
     - DR-2
     - small
     - 226055
   * - ``test_top_review_broadcast_back_to_back``
     - Equal-length broadcast frames released on every port at once, then
       cut-through broadcast frames whose copies end with their writer.
     - DR-4
     - small
     - 403071
   * - ``test_top_review_link_error_walker``
     - A double-bit error written into a link entry ends a lone and a shared
       walker. The broken copies end with ``abort``, no live page is freed and
       later traffic is intact.
     - R2-1
     - small
     - 400727
   * - ``test_top_flush_around_writer_end``
     - A flush removes the only copy of a six-cell cut-through frame whose
       last beats are held back and then released, so that the flush write
       completes from 56 cycles before to 56 cycles after the frame's last
       beat. The offsets are repeated, up to ten passes, until every write
       offset in that range has been hit and all but at most two removal
       offsets (the fall of the queue's ``o_q_nonempty``) from 40 cycles
       before to 40 cycles after the last beat have been seen, because a
       removal can wait a cycle behind another update of its frame. Every
       page of each frame must be free within 4,000 cycles, the page ledger
       must see no page freed twice, and at the end ``PAGE_FAULTS``,
       ``AUDIT_STATUS``, ``AUDIT_ALLOCATED``, ``SHARED_USE`` and
       ``UNCHARGED_PAGES`` must read zero, a leak sweep must end done with no
       page freed, and ``FLUSHED`` must count every flush. Its run (a test
       of ``make test``) took 240 flushes, and the removal showed 6 or 7
       cycles before the APB transfer of the write completed. No removal
       showed 5 cycles after the last beat, because writes aimed there gave
       removals at 4 and at 6 cycles.
     - R5-2
     - small
     - 993970
   * - ``test_top_refused_lone_walker``
     - A 60-cell cut-through frame is the only copy on a best-effort queue
       with the shared pool committed to 64 pages, so that its own cells fill
       the queue's share. The copy is granted with the bound flag and is cut
       by admission after its grant, with a fast writer and a slow reader, a
       slow writer and a fast reader, and both at full rate. The walker must
       free only pages it read, the head page must be freed at the release,
       and pages that the walker never read must stay allocated and show in
       ``UNCHARGED_PAGES``, ``SHARED_USE`` and ``AUDIT_ALLOCATED`` until a
       leak sweep frees exactly those. Then 80 random frames must arrive
       whole and take pages that the walkers freed. In its run (a test of
       ``make test``) each copy was cut at cell 32, each walker freed 31
       pages, the writer stored no page after the cut, so no page was left
       for the sweep, and 8 of the 22 pages the walkers freed were taken
       again.
     - R5-3
     - small
     - 152075
   * - ``test_top_refused_copy_granted_last``
     - A 40-cell cut-through frame to two best-effort queues that hold 25
       and 10 one-cell frames, with ``SHARED_SIZE`` 75 and one cell every 128
       cycles, so that the copies are refused at cells 5 and 10 before their
       grants. The copy refused later is sent first and the other one next,
       both while the writer runs. No walker may free a page, and once the
       writer ends every page must be free and ``AUDIT_ALLOCATED`` and every
       account zero.
     - none
     - small
     - 163212
   * - ``test_top_head_page_reuse``
     - Pairs of frames from one port. Frame A is a cut-through frame with a
       ``tkeep`` hole in cell 2, whose one copy (lone) or two copies end with
       ``abort`` long before its last beat, so that its writer's end releases
       it. The test sets ``LIGHT_SLEEP_IDLE`` to its largest value first, so
       that no bank enters light sleep between the pairs. Zero to seven
       one-cell frames follow, and then frame B, a two-copy
       multicast frame granted on both ports at once or one after the other
       and released by the later finish. The head pages are taken from
       ``alloc_valid``, ``alloc_bank``, ``alloc_index`` and ``walk``. The
       test counts the pairs in which B's head page is A's head page and
       needs three for each of the four kinds of pair. Every frame must
       arrive as the model predicts, every page must be free after each pair,
       and a leak sweep at the end frees nothing. Its run (a test of
       ``make test``) took 40 pairs for 12 head pages taken again, all with
       seven one-cell frames between A and B.
     - R5-4
     - small
     - 723042
   * - ``test_top_drain_at_pop``
     - Power settings that wake a third bank on any bank-slot pressure (limit
       4 in a 32-cycle window, wake latency 8) and drain it after a 32-cycle
       dwell, with every port writing 2- to 12-cell cut-through frames back
       to back. The bank monitor checks its rules at every edge. The test
       counts the drain starts whose bank gave a page at the edge before its
       ``bank_draining`` bit rose and needs four. Every copy must arrive
       whole, and the page totals, the audit and the page faults must be
       clean at the end. Its run (a test of ``make test``) saw 38 drain
       starts of bank 2, 5 of them at such a pop, 4 wakes and 3 shutdowns
       in 6,000 cycles.
     - R5-5
     - small
     - 759474
   * - ``test_top_reclaim_share_one_light_sleep``
     - ``RECLAIM_SHARE`` 1 and ``LIGHT_SLEEP_IDLE`` 8. Forty-four 50-cell
       multicast frames to two ports are stored with four banks awake, and
       then every bank is woken, so that banks 4 to 7 hold no page. A flush
       of the first port's copies and then of the second port's hands the
       frames to reclaim as fast as it takes them. While the second flush
       waits on reclaim, ``CYCLES_LINK_LIGHT_SLEEP`` of every link bank is
       read twice. The idle link banks must sleep through the window less the
       counter latency, because only the banks that hold reclaim's slotted
       reads are held awake. A bank in use that sees no access before the
       window ends is bounded the same way, and the other banks in use must
       sleep no longer than their accesses allow. Reclaim follows the frames
       in release order, so banks 2 and 3, which hold only the last frames,
       see no reclaim read in the window.
       Reclaim must free at least one page in four cycles (its share, the link
       read latency and one cycle) in every 64-cycle window. The idle banks
       are measured again with reclaim idle. Its run (a test of
       ``make test``) measured 0.995 reclaim frees per cycle and 63 in the
       slowest window, and banks 2 to 7 slept 992 to 1,000 cycles of the
       window.
     - none
     - small
     - 702549
   * - ``test_top_model_cases``
     - A store-and-forward frame followed at once by a cut-through frame from
       the same port to the same queue leave in that order (model
       counterexample CE-1).
     - none
     - small
     - fixed per test
   * - ``test_top_four_state``
     - The smoke test on the four-state simulator. Every control output must
       be known from the first open edge after reset.
     - none
     - small
     - fixed per test
   * - ``test_top_idle_power``
     - The idle-power case of the budgets. A commit wakes every bank, then
       256-byte frames at 20% of line rate on every port settle for 40,000
       cycles under the operating settings with the dwell shortened to 1,024
       cycles. The set bits of ``bank_awake`` averaged over the next 20,000
       cycles must be at most 4. A step to line rate on every port for
       10,000 cycles must overflow no MAC FIFO, and every frame must be
       delivered. Link accesses per delivered cell, without the scrub kinds,
       must be at most 2 in the measured window and in the step. The log
       gives the awake count over time, the cycles with ``alloc_stall`` high
       and ``alloc_available`` all low, and the link accesses by kind. The
       per-bank residency counters are read at the start of the settling, at
       the start and the end of the measured window and early in the step,
       and each change must
       match the cycles in which ``bank_awake`` and ``bank_waking`` showed
       that state, within the 512 cycles a counter may lag and the time of
       each read.
       ``CYCLES_ACTIVE`` and ``CYCLES_LIGHT_SLEEP`` are compared as one sum,
       because no observation point shows light sleep.
     - DR-13
     - small, large
     - 104143
   * - ``test_top_two_bank_line_rate_65``
     - Line-rate sources with 65-byte frames on every port from reset, where
       only banks 0 and 1 are awake (``bank_awake`` must read 0x3 at the
       start). No MAC FIFO overflow, 0.830 cells per cycle each way (scaled
       per port on the small build), at most 2 link accesses per delivered
       cell. Pressure wakes are allowed, and the log gives the awake count
       over time and the stall cycles.
     - DR-13
     - small, large
     - 29300
   * - ``test_top_page_stall_free``
     - Light traffic with the buffer nearly free, in four starts joined by
       core resets. Each start sends a frame of 60 to 1,518 bytes on every
       port in the first open cycle, then 30 bursts on one to three ports with idle gaps
       of 40 to 400 cycles, with ``LIGHT_SLEEP_IDLE`` at 64 in one case and 0
       in the other. Pressure wakes are turned off (limit equal to the
       window), so ``STALL_CYCLES`` must read 0, ``PAGE_STALL`` must stay
       clear, no bank may wake and ``BANK_AWAKE`` must read 0x3 after each
       start.
     - none
     - small, large
     - fixed per test
   * - ``test_top_page_stall_full``
     - Held frames fill the two minimum banks and 192 cells more, with
       egress held, light sleep and pressure wakes off, and a wake latency of
       8,192 cycles with the lowest wake mark that the rule allows (6,826
       pages, more than the two banks hold), so the next bank starts to wake
       at the commit and the fill uses up the awake banks during that wake.
       Cells must wait, ``STALL_CYCLES`` must equal the cycles with
       ``alloc_stall`` and ``alloc_exhausted`` high, ``PAGE_STALL`` must be
       set and drive ``o_irq``, both minimum banks must read 0 in
       ``BANK_FREE``, and the waiting cells must go to the woken bank no
       earlier than ``WAKE_LATENCY`` after its wake started. Every copy is
       admitted and delivered whole once egress resumes. With the wake mark,
       drain mark and wake latency back at their reset values and a dwell of
       256 cycles, the extra banks drain and ``BANK_AWAKE`` reads 0x3 again.
       The wake that ends the wait starts for the free pages, so
       ``c_power_wake_by_empty_set`` is not reached.
     - none
     - small
     - fixed per test
   * - ``test_top_drain_under_cut_through``
     - Held frames fill the awake banks under the highest one to fewer than
       192 free pages, with more banks awake than the minimum, so a
       16,383-byte cut-through frame to two ports must write into the
       highest awake bank, which may then drain. The writer is paused there, the
       held frames are released, and the test waits for that bank to drain
       (dwell shortened to 256 cycles). The rest of the frame goes to other
       banks, both copies arrive whole, and the bank shuts down once all its
       pages are free.
     - none
     - small
     - 713196
   * - ``test_top_light_sleep_out_of_reset``, ``test_top_light_sleep_at_low_load``
     - Out of reset no bank is in light sleep before the idle time, and
       after it the awake banks read as in light sleep in
       ``BANK_LIGHT_SLEEP`` and ``CYCLES_ACTIVE`` stops. At 5% load the awake
       banks are sampled in light sleep while ``CYCLES_LIGHT_SLEEP`` grows,
       and frames, then a burst at line rate after a long idle, arrive whole.
     - none
     - small
     - fixed per test
   * - ``test_top_jumbo_across_banks``
     - 16,383-byte frames written one at a time while the banks drain from
       all awake to the minimum (dwell shortened to 256 cycles), then held
       until the awake banks fill and others wake. At least one frame must
       span every bank that was allocatable throughout its write, and at
       least one drain and one wake must start during a frame's write. Every
       frame is delivered whole.
     - none
     - small
     - 161182
   * - ``test_top_flush_beside_reader``
     - Multicast frames to a slow reader port and a held port, with other
       ports taking freed pages at once. The held queue is flushed while the
       reader is inside a frame, in three rounds at different points. The
       reader sends every frame whole, nothing leaves the flushed port,
       ``FLUSH_STATUS`` counts the removed copies and ``FLUSHED`` agrees.
     - none
     - small
     - fixed per test
   * - ``test_top_flush_cut_through_writer``
     - A cut-through frame of 120 cells from a slow writer, with one copy
       flushed after 12 cells while the other copy reads behind the writer,
       while the other copy is held, and when the flushed copy is the only
       one. ``DEPTH`` of the flushed queue must read zero and the model's value
       from the flush's cut-return time after ``FLUSH_STATUS`` shows the
       flush done, because the cut returns every charge of the removed copy,
       also when it was the only copy. It must stay zero while 16 more cells
       are written with the writer active, and after the writer's end. With the writer paused, the accounts are compared with
       the model. The other copy arrives whole, and the lone case returns
       every page.
     - DR-3 (flush part)
     - small
     - fixed per test
   * - ``test_top_writer_stops_without_copies``
     - A cut-through frame of 120 cells from a slow writer whose only copy is
       flushed after 12 cells, in two rounds on different queues. At most 10
       pages are allocated from the flush write on, the queue's accounts
       match the model and ``DEPTH`` reads zero once the rest of the frame is
       taken, and after the drain every page is free and ``UNCHARGED_PAGES``
       reads zero.
     - none
     - small
     - fixed per test
   * - ``test_top_flush_against_grants``
     - Forty one-cell copies on a queue that the scheduler asks for all the
       time, flushed after 2 to 14 grants in five rounds. No grant on the queue
       comes later than 16 cycles after the flush write, and the copies
       granted plus those removed make up the queue.
     - none
     - small, large
     - fixed per test
   * - ``test_top_flush_keeps_later_copies``
     - A held queue of 150 copies from three ingress ports is flushed, and 30
       more copies from two other ports arrive while it runs. The flush
       removes at least the 150, and the later copies reach the queue, count
       in ``DEPTH`` and are sent.
     - none
     - small
     - fixed per test
   * - ``test_top_flush_status_and_refusals``
     - ``START`` for a queue beyond the build, and a second ``START`` while a
       flush of 200 copies runs, set ``FLUSH_STATUS.REFUSED`` and leave the
       second queue alone, and the next accepted ``START`` clears it.
       ``FLUSH_DONE`` and ``o_irq`` after the flush and after the flush of an
       empty queue, ``FLUSHED`` per queue and its clear.
     - none
     - small
     - fixed per test
   * - ``test_top_reclaim_share``
     - ``RECLAIM_SHARE`` committed to 4. Long multicast frames queued on
       pairs of ports are released on every port at once, so every walker
       reads at full rate and each frame goes whole to reclaim when its later
       copy ends. Over the cycles in which reclaim has at least 16 pages to
       free, its frees per cycle must be at least one in the share plus the
       link read turn-around (1/7), on average and in every window of 64
       such cycles. The log gives the walker reads and the link accesses by
       kind per cycle.
     - none
     - small
     - fixed per test

   * - ``test_top_list_cut_rebuild``
     - A double-bit error is written into the next free-list push
       (``LINK_INJECT.NEXT_PUSH``), and frames held on three ports allocate
       until a pop reads it. The bank's lists are cut and rebuilt
       (``BANK_REBUILD``, ``STATUS.REBUILD``, ``REBUILD_DONE``,
       ``LIST_CUTS``), the bank gives no page during the rebuild, and traffic
       goes on. Once quiet, every page is free, ``AUDIT_ALLOCATED`` is 0 and
       the bank has all its pages. The cut is made three times: with
       allocations only, with walkers freeing into every bank, and under
       traffic on every port. The last two aim at CE-6 and CE-7 of the
       model document, and the log counts the frees into the bank in the 12
       cycles before the cut and during the rebuild. Before the third
       cut every bank is kept awake and the buffer is filled and drained
       until no bank has a never-used page left (counted from the null link
       writes of each bank), because a bank with never-used pages pops no
       list and would never read the corrupted entry. The top level shows
       neither the scan index nor pops per list, so a free in the cycle the
       scan reads its index (CE-7) and a pop in flight on the other list
       (CE-5) are reached here only by chance. The allocator unit forces
       them in ``ce5_pop_in_cut_cycle``, ``ce6_push_in_cut_cycle`` and
       ``ce7_free_meets_scan`` of ``test_rebuild_cases``. On the current
       RTL the two cuts under traffic had 11 and 22 frees into the bank
       during its rebuild and none just before the cut, so CE-6 was not
       reached there.
     - DR-9 (rebuild)
     - small
     - 930515
   * - ``test_top_walk_uncorrectable``
     - A frame is stopped in mid-stream, a double-bit error is armed for the
       next chain write (``NEXT_CHAIN``), and the frame goes on. A lone
       walker, then two walkers and reclaim read the broken link. Each
       broken copy ends with ``abort``, ``TX_ABORTED``,
       ``LINK_UNCORRECTABLE``, ``LINK_CAPTURE`` and the interrupts
       ``WALK_UNCORRECTABLE`` and ``RECLAIM_UNCORRECTABLE`` are checked,
       and the pages past the broken link stay allocated, counted in
       ``AUDIT_ALLOCATED``, ``UNCHARGED_PAGES`` and ``SHARED_USE``, through
       later traffic. A sweep then frees exactly those pages.
     - R2-1 (error part)
     - small, large
     - 857773
   * - ``test_top_uncorrectable_reservations``
     - Best effort congests a held queue, a 120-cell best-effort frame loses
       its chain after cell 2 and returns its charges, best effort refills,
       and two scheduled queues fill to their reservations of 600 cells
       with the third invariant checked. Every scheduled frame must be
       delivered, and a sweep recovers the leak.
     - R2-4
     - small
     - 706133
   * - ``test_top_link_corrected``
     - Single-bit errors on chain writes are corrected inline for a unicast
       and a multicast frame (every read counts in ``LINK_CORRECTED``). The
       scrubber finds a held frame's error, writes it back once
       (``LINK_SCRUB_WRITE``, ``SCRUB_PASSES``), and later reads count
       nothing. A double-bit error found by the scrubber is counted and not
       written back.
     - none
     - small
     - 343450
   * - ``test_top_scrub_random_state``
     - Random traffic from random memory contents with the scrubber reading
       every cycle, across a core reset, reports no link error and loses no
       frame. Then single-bit errors on chain writes and pushes under
       traffic with the scrubber running. Whether a write-back met a newer
       write of its entry is not visible at the top level, so that case is
       reached only by chance, and a wrong write-back would show as a broken
       frame.
     - DR-9 (scrubber)
     - small
     - 983378
   * - ``test_top_scrub_power``
     - The scrubber at an interval of 1 while banks shut down and wake. With
       every bank awake (``DWELL`` 64, ``WAKE_LATENCY`` 20), held frames put
       a page in every bank, then ``MIN_AWAKE`` 2 drains six banks under
       light traffic and ``MIN_AWAKE`` 8 wakes them again, in four rounds.
       The bank monitor and the design's assertions must see no access to a
       shut-down or waking bank, and the link error counters, the capture and
       the error interrupts must stay clear.
     - none
     - small
     - 1, 2
   * - ``test_top_sweep_under_multicast``
     - Pages left by a lone walker and by reclaim, then three sweeps each in
       two rounds under multicast traffic with reclaim at its slowest
       (``RECLAIM_SHARE`` 255) and backpressure. Each sweep frees exactly the
       leaked pages of the epoch it leaves, and no page that is live. Every
       frame arrives whole.
     - DR-6
     - small
     - 785106
   * - ``test_top_automatic_sweep_late_pages``
     - With ``SWEEP_AUTO`` set, 20 lone cut-through frames of 1,500 to
       3,000 bytes each have their first link written with a double-bit
       error, with the source giving one cell every 10 to 48 cycles or a
       beat in 15% to 40% of cycles, so that the writer still stores when
       the walk stops and the block starts its sweep. Once each sweep is
       done, every page must be free and ``AUDIT_ALLOCATED``,
       ``UNCHARGED_PAGES`` and ``SHARED_USE`` must read zero. The block starts
       the sweeps, so the page ledger is not used here.
     - none
     - small
     - 917945
   * - ``test_top_sweep_blocked``
     - A sweep with a timeout of 3,000 cycles while an old-epoch frame waits
       on a queue that is not served ends blocked (``SWEEP_STATUS.BLOCKED``,
       ``SWEEP_BLOCKED``) and frees nothing. Once the frame has left, later
       sweeps recover the leak.
     - DR-6
     - small
     - 754958
   * - ``test_top_sweep_after_reset``
     - A core reset with about 1,400 pages allocated, then a little traffic
       and two sweeps, which must free nothing. Stale page state above the
       bump pointers, and the random start state of the page-state memory,
       are left as they are.
     - R2-2
     - small
     - 574397
   * - ``test_top_page_fault_capture``
     - Link entries are written with valid codewords that lead reclaim and
       lone walkers to free pages a second time and lead a free list through
       six live pages and back. The testbench's page invariants are off for
       these injected faults, and a monitor counts the double frees on the
       observation nets. ``PAGE_CAPTURE`` keeps the first fault through
       every later one until it is cleared, then takes the next.
       ``PAGE_FAULTS`` counts every double free and exactly the six refused
       allocations, which do not show on ``alloc_valid``.
     - none
     - small
     - fixed per test
   * - ``test_top_page_faults_in_one_cycle``
     - Lone walkers on every port are led to free sent pages that still
       hold their frame's data, so their copies leave whole, while reclaim
       frees flushed frames' pages a second time. Then a free list is led
       through twelve live pages while reclaim frees 24 pages a second time.
       ``PAGE_FAULTS`` must count exactly every refused allocation and double
       free. ``PAGE_CAPTURE``, cleared before each part, must hold a fault of
       that part: a double free of the first, a led live page before the
       flush of the second, and either kind after it. Faults share a cycle
       where their pages are checked, which for a free is the allocator's
       grant, and neither that grant nor a refused allocation shows on the
       observation nets. The test therefore fails at its end, after its
       other checks, and any other failure fails it as well.
     - none
     - small
     - fixed per test
   * - ``test_top_list_cuts_in_two_banks``
     - The free list of bank 1, then of bank 0, is cut on purpose. One-cell
       frames queue on held ports, and the last one that lands in the target
       bank has its page armed with a double-bit error through
       ``LINK_INJECT``, so that its free is pushed onto the bank's list.
       Frames are then allocated until ``LIST_CUTS`` moves, with drains and
       pressure wakes kept off. The test fails if the bank runs out of free
       pages first. After each cut ``LINK_CAPTURE`` must show the corrupted
       page as an uncorrectable pop, ``LIST_UNCORRECTABLE`` and
       ``REBUILD_DONE`` must be raised, and no other bank may show in
       ``BANK_REBUILD``. At the end ``LIST_CUTS`` and ``LINK_UNCORRECTABLE``
       count exactly two, every page of both banks is free again and no page
       fault was counted.
     - none
     - small
     - fixed per test
   * - ``test_top_review_overflow_two_ports``
     - A scheduled queue with overflow and a reservation of 12 cells takes a
       12-cell frame from port 0 and a 6-cell frame from port 1, then twelve
       rounds of interleaved frames of 1 to 10 cells from both ports, held or
       granted. The accounts must match the model while the queue is held,
       and ``INGRESS_SHARED`` of both ports must read 0 after every round.
       Best-effort frames from port 1 are then still admitted under an
       ingress limit of 40.
     - R2-6
     - small
     - fixed per test
   * - ``test_top_copy_pool_kept``
     - Classes 0 and 1 are scheduled without overflow, 1,280 one-cell
       broadcast frames fill the class-0 reservations, and a second commit
       moves the reservations to class 1 without lowering ``SHARED_SIZE``.
       The commit must wait pending while the class-0 cells would count as
       shared use above the pool, and class-1 cells offered meanwhile are
       refused at admission. After it applies, class 1 fills, and no copy may
       be dropped for lack of a copy entry (``DROP_COPY_POOL`` 0, no
       ``COPY_POOL_EMPTY``), every copy is delivered and every account returns
       to zero.
     - none
     - small
     - fixed per test
   * - ``test_top_reservation_moved``
     - A commit moves a reservation of 6,000 cells off a full scheduled queue
       to an empty one and keeps ``SHARED_SIZE``. The queued cells would then
       count as shared use far above the pool, so the commit must wait
       pending with ``ACTIVE_RESERVATION`` unchanged until the queue has
       drained far enough, then apply, after which 600 frames to the new
       queue are all delivered. The third invariant is checked throughout.
     - none
     - small
     - fixed per test
   * - ``test_top_release_bound_single``
     - On an idle block, a 64-cell multicast frame to two ports.
       ``UNCHARGED_PAGES`` and ``SHARED_USE`` are read from 9 cycles past the
       released-frame bound after the later copy's last beat (28 cycles on
       the small build) and compared with the model, which lets a frame's
       pages stay out of the shared use for the bound after its last paying
       copy ends. A register read takes 18 to 21 core cycles, so a count up
       to about 48 cycles after the last beat can pass here. The checker's
       bound on released frames is exact.
     - none
     - small
     - fixed per test
   * - ``test_top_release_bound_during_flush``
     - The same reads, with the later copy ending while a flush of 40 frames
       of 32 cells keeps reclaim busy, at ``RECLAIM_SHARE`` 255.
     - none
     - small
     - fixed per test
   * - ``test_top_released_under_reclaim_backlog``
     - ``RECLAIM_SHARE`` 255, 600 reserved cells on one queue and the rest of
       the pool shared. 32-cell multicast frames on three port pairs are
       released while flushes of 32-cell frames keep reclaim busy, the pool
       is full and best-effort and scheduled frames keep arriving.
       Alternating ``UNCHARGED_PAGES`` and ``SHARED_USE`` reads are compared
       with the model, and free plus ``UNCHARGED_PAGES`` is checked against
       the unused reservations at each read. No scheduled copy may be lost,
       the accounts must read zero at the end, and every frame must match the
       model.
     - none
     - small
     - fixed per test
   * - ``test_top_release_burst_distinct_frames``
     - A shared pool of a quarter of the buffer is full of best effort, and
       the rest is reserved for an idle scheduled queue. The walker of every
       egress port is granted a 32-cell two-copy frame while the other copy
       waits on a held queue, and is held with all but the last cell read.
       The other copies are then flushed, so each walker's finish ends the
       last reference of its frame. The walkers are let go in one cycle while
       a flush of 128 one-cell frames runs, each of them left with only the
       flushed copy. ``UNCHARGED_PAGES`` and ``SHARED_USE`` are read back to
       back from the last beats until the flush is done, and compared with
       the model, which lets a released page stay out of them for the gap
       ``G`` of the interface specification (Pages that no copy pays for).
       From ``G`` cycles after its last beat, every page of a walker's frame
       that is not yet freed must be in both. No walker may free a page,
       every copy must leave or be flushed as the model predicts, ``FLUSHED``
       must count each flush, and the accounts, the page total, the page
       faults and the audit must be clean at the end.
     - none
     - large
     - fixed per test
   * - ``test_top_flush_rate``
     - A queue of 64, then 160, one-cell copies is flushed while every
       ingress port sends at line rate and every egress port is granted on
       its other queues, first from that traffic alone and then with a
       backlog of as many short frames on every port, released just before
       the flush, so that grants come nearly every cycle. The time from the
       write to ``FLUSH_DONE`` on
       ``o_irq`` must be within ``4 × n + 32`` cycles plus the 16 cycles the
       flush may take to take effect and the 4 of the interrupt, with ``n``
       the copies removed, and the log gives the cycles per copy. A flush
       removal that meets a copy-pool drop is not tested.
     - none
     - small
     - fixed per test
   * - ``test_top_link_light_sleep``
     - Reset values of ``LINK_LIGHT_SLEEP``, ``SWEEP_AUTO`` and
       ``CYCLES_LINK_LIGHT_SLEEP``. With ``LIGHT_SLEEP_IDLE`` at 0, after an
       access in every awake link bank, neither ``LINK_LIGHT_SLEEP`` nor
       ``BANK_LIGHT_SLEEP`` shows a bank in light sleep and no counter
       moves. At 100, quiet and with a scrubber read every 300 cycles, the
       status matches the link accesses seen on the observation nets, and
       each counter grows by the predicted light-sleep cycles within the
       512-cycle counter latency.
     - none
     - small
     - fixed per test
   * - ``test_top_apb_clocks``
     - Register writes, read-backs and reads with ``i_pclk`` at 1/4, 1/2, 2
       and 4 times ``i_clk`` (2 ps off each ratio, so that the phases drift),
       back to back and with 3 idle cycles between accesses. Each wait is
       compared with 6 ``i_pclk`` cycles plus 8 ``i_clk`` cycles, and the log
       gives the mean and worst wait by register.
     - none
     - small
     - fixed per test
   * - ``test_top_reclaim_share_link_load``
     - ``RECLAIM_SHARE`` 4, the scrubber reading every cycle and two awake
       banks kept at two. Forty-cell multicast frames on three port pairs
       are read at full rate while every ingress port writes at line rate,
       which keeps the busiest link bank above 90% busy. Reclaim's frees per
       cycle with a backlog must reach the guaranteed rate, and no chain may
       wait longer between two frees, with the free port open, than one
       share and the read turn-around per chain in progress.
     - none
     - small
     - fixed per test
   * - ``test_top_flush_reserved_queue``
     - A scheduled queue without overflow holds 1,140 cells of its 1,200
       reserved in frames of 30 cells, best effort with alpha 8 fills a shared pool of
       ``NUM_PAGES`` − 512 − 1,200 pages, and ``RECLAIM_SHARE`` is 255. The
       queue is flushed while best effort keeps arriving, then refilled
       with 1,140 cells within its reservation while the flushed pages wait
       for reclaim. The lowest ``free_count``, ``STALL_CYCLES`` and the
       cycles with no bank offering a page are reported. With the block
       quiet, ``UNCHARGED_PAGES`` must cover the flushed pages still
       allocated just after the flush. The flush is timed from the completed
       write to the rise of ``o_irq`` on ``FLUSH_DONE``, and must take no more
       than its bound plus the 16 cycles it takes to take effect and the 4
       cycles that ``o_irq`` may lag. No refill copy is lost, and every
       account and the page total read zero at the end.
     - none
     - small
     - fixed per test
   * - ``test_top_jumbo_discards``
     - With the shared pool full, every port sends a 9,000-byte scheduled
       frame at once, three times, with a ``tkeep`` gap in the middle or the
       error bit on the last beat. Every jumbo frame is discarded, a
       scheduled frame sent after each on every port leaves whole, and the
       accounts are compared with the model after each round and read zero
       at the end.
     - none
     - small
     - fixed per test
   * - ``test_top_refused_copy_charged``
     - A cut-through frame of 100 cells of class 7 goes to a queue without a
       reservation, which its source's ingress limit refuses at cell 2, and
       to one within its reservation. Best effort fills 85% of the shared
       pool, because the first copy must still be admitted at its first
       cells with a sure outcome. ``DEPTH`` of
       the refused copy's queue is read against the model every 200 cycles
       while the frame is written, and must reach 100 once it is. The
       scheduled copy then leaves whole, the refused one with ``abort`` after
       2 cells.
     - R3-1
     - small
     - fixed per test
   * - ``test_top_flush_stops_writer``
     - With the shared pool full, a cut-through frame of 200 cells with one
       copy, then one with two copies, is flushed in mid-write. After the
       flush of a copy with another still queued the writer goes on, and
       after the flush of the last one no page is allocated for the rest of
       the frame. Each removed copy returns every charge at its cut, so
       ``DEPTH`` of each flushed queue must be within the model and zero from
       the flush's cut-return time after ``FLUSH_STATUS`` shows the flush
       done, once the writer has stopped, and just before the last beat. After it ``DEPTH`` reads
       zero, and the accounts, ``UNCHARGED_PAGES`` included, are compared
       with the model.
     - R3-2
     - small
     - fixed per test
   * - ``test_top_automatic_sweep``
     - With ``SWEEP_AUTO.ENABLE`` set and the shared pool full, a lone walker
       stops on a link written with a double-bit error through
       ``LINK_INJECT``. The block must start a sweep, which waits for the
       full pool's frames of the old epoch. Meanwhile ``UNCHARGED_PAGES``
       must equal the pages left behind the link. Once those frames leave,
       the sweep frees exactly those pages.
     - R3-5
     - small
     - fixed per test
   * - ``test_top_broken_before_length``
     - A cut-through frame of 60 cells whose link at cell 5 is broken while
       its writer is active, first with two copies and then with one lone
       walker. Once the last walk has stopped, the writer stores no more of
       the frame. The pages allocated for it are counted at the allocation
       observation point. They must include the page after the broken link,
       may go at most 2 cells past the cell at which the model stopped the
       writer, and no page is allocated for the rest of the frame. With the
       source held at cell 30, every account is compared with the model, the
       allocated pages of ``free_count``, the page ledger and ``FREE_PAGES``
       must agree, and ``DEPTH`` of each queue must read zero and the model's
       value, because a copy that its walker ends while the writer is active
       returns every charge at its cut. The accounts are read from the
       walker's cut-return time after the later of the last beat of the
       broken copies and, for the lone walker, its free of the last page
       before the broken one. After the last beat these checks are repeated
       with ``DEPTH`` at zero, and ``UNCHARGED_PAGES`` and
       ``SHARED_USE`` must equal the pages left behind the link. After a
       sweep frees them, ``DEPTH`` of each queue and every account read
       zero.
     - none
     - small
     - fixed per test
   * - ``test_top_cut_copy_flush_reservation``
     - A 16,383-byte cut-through frame of class 7 is the only copy on a
       queue with a reservation of 128 cells and no overflow. Its source is
       paused at cell 100, so no cell is on its way when the queue is
       flushed. ``DEPTH`` of the queue is read from the cut-return time
       after ``o_irq`` rises on ``FLUSH_DONE`` and must read zero, and the
       accounts, ``UNCHARGED_PAGES`` at the frame's stored pages included,
       are compared with the model while the writer is still active. A
       scheduled frame of 120 cells from another port must then be admitted
       to the queue and leave whole. The rest of the large frame is taken
       without a page, and from the writer end plus the released-frame gap
       (28 cycles) ``UNCHARGED_PAGES`` and ``SHARED_USE`` must still hold the
       frame's pages not yet freed. Every account and the page total read
       zero at the end.
     - none
     - large
     - fixed per test
   * - ``test_top_cut_copy_link_error_reservation``
     - As above, with the copy ended by its walker instead of a flush. The
       link of cell 5 is written with a double-bit error through
       ``LINK_INJECT.NEXT_CHAIN``, the source is paused at cell 100, and the
       held port is then released. ``DEPTH`` is read from the cut-return
       time after the later of the broken copy's last beat and the lone
       walker's free of the last page before the broken one, and must read
       zero. The scheduled frame of 120 cells must be admitted and leave
       whole, and once the writer has ended the pages past the link are left
       for a sweep. The page ledger takes the pages stored for the broken
       frame before the scheduled frame is sent, so the pages that the
       scheduled frame takes again after the lone walker's frees are not
       counted as the broken frame's. The sweep frees exactly the pages past
       the link, and then every account reads zero.
     - none
     - large
     - fixed per test
   * - ``test_top_cut_copy_multicast_exact``
     - A 16,383-byte cut-through frame of class 2 to two held ports. One
       copy is flushed with the source paused at cell 100, the writer goes
       on for the other, and that copy leaves whole. ``DEPTH`` of both
       queues, ``INGRESS_SHARED`` of the source, ``SHARED_USE``,
       ``UNCHARGED_PAGES`` and ``FREE_PAGES`` must each equal the model's
       single value with both copies at cell 100, after the cut, with the
       writer paused at cell 160, once all 256 cells are written, and after
       the drain. ``DEPTH`` of the flushed queue is also read from the
       cut-return time after ``FLUSH_DONE``.
     - none
     - large
     - fixed per test
   * - ``test_top_multicast_under_overload``
     - The set-up of ``test_top_scheduled_under_overload``, with every
       fourth frame a class 7 multicast frame with one copy on a queue with a
       reservation of 192 cells and one on a queue of an overloaded port
       without one, which is charged to the shared pool. It reports the
       scheduled loss within the reservation, which must be none, and the
       worst scheduled first beat, which must be at most 20 cycles.
     - none
     - large
     - fixed per test
   * - ``test_top_export_after_grant``
     - Two stored frames on one queue and one grant, then a stored frame
       with a slow cut-through frame behind it and one grant, then mixed
       traffic on a few queues. An export checker samples every queue at
       every edge. With the bound flag low the length must be exactly the
       head frame's, or in the load time after a grant the granted or the
       next frame's, and with the flag high no frame that it can describe
       may be longer.
     - none
     - small
     - fixed per test
   * - ``test_top_bound_after_max_length_commit``
     - Slow cut-through frames of 1,700 to 2,500 bytes under a maximum
       length of 3,000. A commit lowers it to 1,500 just after a cell
       boundary of the frame, and the queue is granted while the writer
       runs, then commits alternate between both maxima under 24 frames
       from two ports. With the bound flag high at the grant or in any cycle
       before, no frame sent may be longer than the export. The frames
       sent are compared with those offered, whole or aborted at a cell,
       and not with the model, which does not follow a maximum length that
       changes within a frame.
     - none
     - small
     - fixed per test
   * - ``test_top_export_latency``
     - Stored and cut-through frames, unicast and multicast, to empty queues
       of classes 6 and 7, one at a time on an idle block with light sleep
       off and then among busy background traffic with light sleep after 4
       idle cycles. Each copy is timed from its frame's last beat (its first
       cell when cut-through) to the rise of ``o_q_nonempty``, and from a
       cut-through frame's last beat to the export of its final length, and
       the times are logged and checked against the specification's bounds,
       with the added edges that the ports do not show counted on the high
       side from allocations, ``alloc_stall``, link accesses, other
       enqueues, writer ends and grants.
     - none
     - small, large
     - fixed per test
   * - ``test_top_cut_first_beat_slow_writer``
     - A class 6 cut-through frame of 1,239 bytes to a port whose request is
       held, with the ingress offering a beat in 10, 25, 40 and 60% of
       cycles. The copy is granted as soon as it is queued, and its first
       beat must be taken within 20 cycles of the grant while the later
       cells are still arriving.
     - none
     - small
     - fixed per test
   * - ``test_top_cut_first_beat_burst``
     - Class 6 cut-through frames of 127 bytes from port 8 to ten ports,
       each round behind a broadcast burst of green and red frames from the
       other ports whose queues stay closed. Every first beat at an idle
       port must be taken within 20 cycles of its grant. In the runs made so
       far no grant came before the second cell was stored, so the case
       passes on the current design (worst 9 cycles) and does not reach the
       late first beat that a burst can cause.
     - none
     - large
     - fixed per test
   * - ``test_top_held_last_beat_returns``
     - A multi-cell frame A and two short frames B and C, all unicast, on
       one queue of one port. A test sink holds ``i_tx_tready`` low on A's
       last beat until 0 to 2 cycles after C's grant, so C's walk starts
       while that beat is still in the port's output. A port that does not
       take C while it holds that beat is released after 200 cycles, and
       the case then does not reach the overlap. The port is then
       granted once more, and after the drain ``UNCHARGED_PAGES`` and
       ``SHARED_USE`` must read 0 and every account must match the model.
       The RTL assertions on held pages run throughout.
     - none
     - small
     - fixed per test

Cover points
------------

The cover properties in the RTL and in the bound cover module of the
top-level testbench (``dv/tb/ism_tb_cover.sv``) are the cover points of this
plan. Under ``make test COVERAGE=1`` every Verilator run counts them, and
``make coverage`` lists each one that no unit or top-level test reached. A cover
point that is not reached, or a line or branch figure under 90%, fails the
report unless ``dv/coverage_known_misses.txt`` names it with its reason. A
listed miss that the data shows met also fails the report, so that the list
cannot hide a later regression of the same point.

.. list-table::
   :header-rows: 1
   :widths: 22 18 60

   * - Cover point
     - Unit
     - Case
   * - ``c_writer_wait``
     - ``ism_write_alloc``
     - The first cell of a cut-through frame waits because the writer of its
       queue is still active.
   * - ``c_hold_full``
     - ``ism_write_alloc``
     - A last cell, or the first cell of a cut-through frame, finds the hold
       stage full.
   * - ``c_chain_stall``
     - ``ism_write_alloc``
     - A cell with a bank to take it waits for the link write in the bank of
       the frame's previous page.
   * - ``c_cut_through_abort``
     - ``ism_write_alloc``
     - The last cell of a cut-through frame carries an error.
   * - ``c_discard``
     - ``ism_write_alloc``
     - A store-and-forward frame is discarded after its first cell, for an
       error or for a refused cell.
   * - ``c_refused_out``
     - ``ism_write_alloc``
     - A later cell of a frame arrives with every copy refused by admission.
   * - ``c_empty_frame``
     - ``ism_write_alloc``
     - The first cell of a frame has no copy left and is not the frame's last
       cell.
   * - ``c_port_held``
     - ``ism_write_pick``
     - A port with a cell waiting is held at the pick while its chain writes
       or its hold are pending.
   * - ``c_corner_discard_mid_frame``
     - bound cover module
     - A store-and-forward frame of two or more stored cells is
       discarded and handed to reclaim.
   * - ``c_corner_flush_beside_reader``
     - bound cover module
     - A flush removes a copy of a frame that another copy still reads.
   * - ``c_corner_drain_under_writer``
     - bound cover module
     - A bank starts to drain while an active cut-through writer has
       written pages of its frame there.
   * - ``c_corner_list_uncorrectable``
     - bound cover module
     - A free-list pop returns an uncorrectable link.
   * - ``c_corner_jumbo_every_bank``
     - bound cover module
     - A frame is enqueued whose cells went to every awake bank, with
       more than two awake.
   * - ``c_review_multicast_release``
     - bound cover module
     - Reclaim takes a released frame whole, head page last (DR-1).
   * - ``c_review_finish_forwarded``
     - bound cover module
     - Two frame-state operations on one frame meet in the pipeline and
       are forwarded (DR-4).
   * - ``c_review_sweep_under_release``
     - bound cover module
     - Reclaim takes a released frame while a sweep runs (DR-6).
   * - ``c_review_core_reset_mid_frame``
     - bound cover module
     - The core reset is asserted right after a cycle in which an ingress
       beat was offered (DR-8).
   * - ``c_review_backlog_refusal``
     - bound cover module
     - A best-effort copy is refused for enqueue backlog (DR-10).
   * - ``c_review_two_bank_write_wait``
     - bound cover module
     - A write waits for a bank slot with two banks awake (DR-13).
   * - ``c_power_wake``
     - bound cover module
     - A bank starts to wake.
   * - ``c_power_wake_complete``
     - bound cover module
     - A waking bank becomes awake.
   * - ``c_power_drain_start``
     - bound cover module
     - A bank starts to drain.
   * - ``c_power_drain_return``
     - bound cover module
     - A draining bank returns to service.
   * - ``c_power_shutdown``
     - bound cover module
     - A drained bank shuts down.
   * - ``c_power_light_sleep_entry``
     - bound cover module
     - An awake data bank enters light sleep.
   * - ``c_power_light_sleep_exit``
     - bound cover module
     - A data bank leaves light sleep.
   * - ``c_power_link_light_sleep_entry``
     - bound cover module
     - A link bank enters light sleep.
   * - ``c_power_link_light_sleep_exit``
     - bound cover module
     - A link bank leaves light sleep.
   * - ``c_power_wake_by_free_pages``
     - bound cover module
     - A wake starts because the free pages fell under the wake mark.
   * - ``c_power_wake_by_pressure``
     - bound cover module
     - A wake starts because writes waited for bank slots past the
       pressure limit.
   * - ``c_power_wake_by_empty_set``
     - bound cover module
     - A wake starts because a cell found no page in the awake set.
   * - ``c_commit_pending_applies``
     - bound cover module
     - A pending commit applies once the shared use fits.
   * - ``c_flush_meets_grant``
     - bound cover module
     - A flush starts in the cycle of a grant on the same queue.
   * - ``c_flush_meets_writer``
     - bound cover module
     - A flush removes a copy whose cut-through writer is still active.
   * - ``c_copy_pool_drop``
     - ``ism_queue``
     - A copy is dropped for lack of a copy entry. Settings that a commit
       accepts never run the copy pool dry, because every queued copy holds a
       cell of its queue's count and the counts stay within the reservations
       plus ``SHARED_SIZE``, 512 pages below the pool's ``NUM_PAGES``
       entries. The queue unit's ``pool_exhaustion`` case reaches it.
   * - ``c_sweep_frees``
     - bound cover module
     - A sweep ends having freed pages.
   * - ``c_sweep_blocked``
     - bound cover module
     - A sweep ends blocked.
   * - ``c_rebuild_done``
     - bound cover module
     - A cut free list is rebuilt.
   * - ``c_walk_uncorrectable``
     - bound cover module
     - A walker's link read is uncorrectable.
   * - ``c_scrub_write_back``
     - bound cover module
     - The scrubber writes a corrected entry back.
   * - ``c_refused_cut_through_copy``
     - bound cover module
     - A copy of an active cut-through frame is refused or cut.
   * - ``c_drop_threshold``
     - bound cover module
     - A copy is refused by the reservation or shared threshold.
   * - ``c_drop_ingress_limit``
     - bound cover module
     - A copy is refused by the ingress limit (DR-5).
   * - ``c_drop_backlog``
     - bound cover module
     - A copy is refused for enqueue backlog.
   * - ``c_drop_red``
     - bound cover module
     - A copy of a red frame is refused.
   * - ``c_back_to_back_every_port``
     - bound cover module
     - In one run, every port is granted in the cycle after another
       grant (DR-12).

Known issues
------------

One test case is marked as an expected failure, a case that the tests cannot
judge.

* ``test_top_page_faults_in_one_cycle``: the counts of double frees and
  refused allocations are exact and ``PAGE_CAPTURE`` holds a fault of each
  part, but whether faults fell in one cycle cannot be judged. The
  allocator checks a free at its grant, one a cycle, which no observation
  point shows, since ``free_valid`` with ``free_ready`` is the source's slot
  taking the free, and a refused allocation shows at none. So no top-level
  test sees whether ``PAGE_CAPTURE`` takes a double allocation before a
  double free of the same cycle. The register file's unit test counts
  several faults in one cycle, but it is handed the fault to capture and
  does not check that choice.

Limits of the model and the tests
---------------------------------

The model takes every admission setting from the commits that the tests
make, and its rules are described in the model document. It sees neither
when a cell is decided nor the shared use, so it accepts either outcome of a
decision that lies within a band around a threshold, and a test that needs a
sure outcome keeps its queues far from the band or holds their egress ports.
Once the copies have left, an admission above the highest threshold that
the bounds allowed fails the model. A smaller excess, within the bounds, is
caught only by ``test_top_best_effort_share``. A test drains until the model expects no
copy and ``o_q_nonempty`` has stayed low for 64 cycles, because copies with
an open decision do not hold the drain.
The random and rate tests
use green and yellow frames only, and red frames are tested on their own. An
egress frame whose bytes match two heads of one queue is taken as the first
of them. The register tests cannot force the end of the
post-reset initialization to be seen, because it lasts about 4 ``i_pclk``
cycles, which is the window in which an access can end either way. They
check that no access fails after a completed one and that every access
issued more than 4 ``i_pclk`` cycles after the initialization completes. The
WC tests reach only the bank counters and ``RX_NO_DESTINATION``, and the W1C
test of ``AUDIT_STATUS`` only writes a zero register, because the other
events cannot be raised on a clean block. The line-rate rates are measured over a window, which can cut one
frame per port at each end, so the rate check allows that much below the
target. The scheduler paces each port to the line rate on average, and a grant
that comes late is not made up.

The specification does not say which awake bank an allocation takes, so the
drain and jumbo tests steer their case through the free pages of each bank.
The drain test fills the lower banks until a long frame cannot fit in them,
which reaches its case whatever the choice. The jumbo test only records
which banks each frame used, and it fails, saying so, if no frame spanned
every allocatable bank. The small build has no idle-power figure of its own,
and its idle test applies the large build's limit of 4 awake banks unscaled.
The 65-byte test starts from two awake banks but does not keep them at two,
because a pressure wake is part of the design.

The reclaim-share test loads the link memories with about 0.8 accesses per
cycle over all awake banks, so reclaim finds many free slots and frees well
above its share. It shows that the share is kept under full walker load, but
not that the link arbiter enforces it when the other kinds fill every slot.
No test measures the order in which reclaim serves its chains. The flush tests
learn that a flush is done from ``FLUSH_STATUS``, read about every 32 cycles,
so the check that no grant comes while a flush runs covers the time from 16
cycles after the write to that read.
A copy that reached its queue around a flush's write may or may not be
removed, and when the count does not tell, the model keeps it open. The next
flush of the queue counts such a copy as open too, and once that flush is done
on a queue with no grant the copy is gone whichever flush removed it.

The third invariant is checked in the form that needs only the model. Because
every queued copy pays for every page of its frame, the stored cells of the
frames with a queued copy are the charged pages, and ``NUM_PAGES`` less them
is exactly the free plus uncharged pages. The testbench takes the lower bound
of that sum and the lower bound of the unused reservations, the one with the
highest ``Q`` of each queue, so that no open decision can fail the check. It
then fails only when the queues' shared parts exceed ``NUM_PAGES`` less the
reservations, and it does not see the design's own count of uncharged pages,
which the design checks with an assertion of its own. The tests that fill the
pool log the least margin that the check saw.

A cut-through copy that ends while its writer is active returns every charge
at the cut, within the specification's time for the cut's source after the
request. The model sees neither the request nor the decisions. It takes the
request to be no later than the status that shows a flush done, or than the
copy's last beat for a walker's end, and a walker's finish to wait one cycle
more for each removal of a running flush whose writer is active. A walker
that may be lone raises its finish only once its last free has passed the
allocator's free port, which the specification does not bound, so its
charges stay in the high bounds until the testbench gives the model a bound
from the frees it sees or until the writer end, which waits behind the
finish. The charges
leave the low bounds at once and the high bounds by the cut-return time after
that cycle, and a cell that arrives before then counts in the high bounds
until then. When the frame's last beat comes before a cut is due, the cut may
reach admission after the last cell was decided, and the charges stay in the
high bounds until the decision lag and 2 cycles after that beat. A register
read shows the accounts of some cycle of its access, so the model drops a
return from the high bounds only once it was due before the access started.
A lone walker's cut counts only the head page in ``U``, so the pages that the
walker freed leave the model's bounds of ``UNCHARGED_PAGES`` and
``SHARED_USE`` with their frees. The walker counts the pages it left behind
the broken link when the walk stops, and the writer end those stored after
that. The model does not see when the walk stopped, so its low bounds leave
out the frame's pages past the one that the broken link points to until the
released-frame gap after the writer end. A test that holds the walker's port
until the writer is paused tells the model that every page stored by then
was stored before the walk, and those pages count at the cut. The specification gives no bound from a frame's last beat at the port
to its writer's end, so the tests read the returned charges no earlier than
the decision lag and 2 cycles after that beat. ``test_top_cut_copy_*`` pause
the writer before the cut, so that no cell is on the cut's way and every
account has one value.

In ``test_top_release_burst_distinct_frames`` the testbench drives
``i_tx_tready`` of every egress port itself. A walker raises its finish no
later than its last beat, and it can raise it as soon as it has read the
frame, so the test holds each walker with its last cell unread, as the data
reads on the observation nets show, and lets all of them go in one cycle.
Each finish then lies between the walker's last data read and its last beat,
and the test logs both for every port. In its run the walkers read four cells
ahead of the beats, so each was held with 216 of its 256 beats taken. After
the let-go the twelve last data reads fell in one cycle, 7 cycles later, and
the twelve last beats in one cycle, 39 cycles later. A flush removal cannot
be placed in a chosen cycle from the ports, because the flush takes effect at
an unknown point within 16 cycles of the write and each removal can wait
behind other requests. The walkers are therefore let go 16 cycles after the
APB write of the flush completed, when the flush has surely taken effect. The
test checks that no walker read its last cell before then, and that fewer
cycles passed from the start of that access to the last beat than the flush
has copies. A flush removes at most one copy a cycle, so it still has
removals to make while the finishes arrive, and each of its removals ends the
last reference of a frame. The ports do not show whether a removal reaches
the readers' port among the finishes or is held while the released frames
waiting for reclaim are at their mark. The test logs the operations of that
port from its access net, an observation point. In the same run the port took
an operation in each of the 28 cycles from the last data reads on, of which
12 were the walkers' finishes and 16 flush removals. The flush took 509
cycles from the write to ``FLUSH_DONE`` for its 128 copies, so its removals
were held for much of the rest of that time. A copy dropped for lack of a
copy entry cannot take part, because settings that a commit accepts never run
the copy pool dry. No frame arrives during the burst, so admission decides no
cell while released pages are outside ``U``. A register read takes about 20
cycles, so a count that is later than ``G`` by less than two reads can pass,
and ``G`` is checked to the cycle only by assertions.

The line-rate tests through the frame state count its operations from the
ingress and egress streams and the flush status rather than from the frame
state: a grant and a finish for each delivered copy of a multicast or
cut-through frame, one enqueue for each such frame, one writer end for each
cut-through frame, and one operation for each removed copy. The count in the
window is of the operations that the design took, which stays below what the
sources offer where the traffic is held back, and the log gives both. The
access nets have one bit per copy of the frame state, so the limit of one
read and one write per copy per cycle can only fail on an unknown value or a
missing net. The tests take bit 0 of each net as the W-writer copy. The
``walk`` net is 72 bits per port on the large build, not the 63 of the
specification's table, so the tests find the cut-through and shared flags by
counting from the top. A bound grant exports the port's maximum length, so
the scheduler stand-in holds a paced port until the frame of a bound grant
has left and then paces it from the length sent.

In ``test_top_flush_reserved_queue`` reclaim frees the flushed pages before
the refill needs them, and the lowest ``free_count`` of the run was 894. No
reserved cell waited for a page, so the bound of ``4 × RECLAIM_SHARE + 64``
cycles on such a wait is not reached by this test.

In ``test_top_refused_lone_walker`` the writer stored no page after admission
cut its only copy, so the pages that a lone walker leaves to the sweep behind
its final count were never there, and that part of the rule is not reached.
``test_top_flush_around_writer_end`` uses frames of one shape from one port
with nothing else in the block, so the writer's end passes an idle pipeline.
In ``test_top_drain_at_pop`` 35 of the 38 drains ended without a shutdown and
the bank gave pages again afterwards, which the specification does not
describe. The bank monitor accepts it. The model's count of the copies that a
flush may remove takes a copy with an open admission decision as sure, so a
flush of a queue near its shared threshold can fail the model although the
design is right. The tests keep flushed queues away from their thresholds.

Planned cases
-------------

These cases are not written yet. Every part they need is now in the RTL.

.. list-table::
   :header-rows: 1
   :widths: 10 60 30

   * - Row
     - Planned case
     - Needs
   * - R2-3
     - Cut-through multicast with one best-effort destination queue at its
       shared threshold and one with room, the second copy arriving whole
       (the reservation variant is ``test_top_cut_through_refusal``)
     - Admission, register file
