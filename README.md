# Insch-MMU

Insch-MMU is the shared-buffer memory manager of a 12-port, 10 Gb/s time-sensitive Ethernet switch.
It stores frames in 64-byte pages of a shared SRAM buffer, links the pages of a frame through an
ECC-protected link memory, queues frames as copies on 96 egress queues, and hands them to a
time-aware scheduler that sits outside the block. Everything runs in one core clock (425 MHz target
on ASAP7) except the APB register slave.

```
        ingress AXI4-Stream x12                                      egress AXI4-Stream x12
               |                                                              ^
        +------v-------+   +-------------+   +--------------+          +------+-------+
        | ism_ingress  |   | ism_admit   |   | ism_alloc    |<--frees--| ism_egress   |
        | beat->cell   |   | Q, U, I(p), |   | free lists,  |          | chain walker,|
        | cell FIFO    |   | thresholds  |   | caches, bump |          | cell->beat   |
        +------+-------+   +--^------+---+   +--^---+-------+          +-+--+----+----+
               |              |copies|charges    |   | pop                | |  ^    | returns
        +------v--------------+------v-----------+---v----+  reads       | |  |    +--> ism_admit
        | write pipeline: pick, admission stage,          |--------------+ |  | grant
        | bank select, write, link, frame context, hold   |                |  |
        +------+-------------+-----------------------+----+          +----+--+--------+
               | data        | chain                 | frames        | ism_queue      |<-- scheduler
        +------v------+ +----v---------+             +-------------->| queues, copy   |--> head length,
        | ism_bank    | | ism_link     |<----------------------------| pool, frame    |    bound flag
        | 16 banks,   | | SECDED next  |<--------+                   | state, flush   |
        | arbiters    | | pointers,    |         |                   +-------+--------+
        |             | | scrubber     |         |                           | release
        +------^------+ +------^-------+   +-----+--------+                  |
               |  shutdown     |           | ism_reclaim  |<-----------------+
        +------+---------------+---+       +--------------+
        | ism_power: awake, drain, |       +--------------+
        | wake, shutdown per bank  |       | ism_audit    |<-- allocations, frees, cache entries
        +--------------------------+       | page state,  |--> verdicts, sweep frees,
                                           | sweep, scan  |    rebuild pushes (to ism_alloc)
                                           +--------------+

        APB --> ism_csr (registers, commit, interrupts) --> settings
                      ^ counters
                 ism_stats
```

## Builds

| Build | Ports | Queues | Banks | Pages | Buffer | File list |
|---|---|---|---|---|---|---|
| Large | 12 | 96 | 16 | 32,768 | 2 MiB | `rtl/ism_large.f` |
| Small | 6 | 48 | 8 | 8,192 | 512 KiB | `rtl/ism_small.f` |
| Formal | 2 | 4 | 4 | 32 | 2 KiB | `rtl/ism_formal.f` |

## Features

- 64-bit AXI4-Stream ingress and egress per port, frames of 1 to 16,383 bytes, `tuser` with egress
  port bitmap, class, color, stream ID and cut-through request.
- Store-and-forward and cut-through forwarding, unicast and multicast.
- Admission of every copy of a cell in one cycle: reserved pools for scheduled classes, a shared pool
  with dynamic thresholds (alpha from 1/64 to 8, lower for yellow), red frames dropped, per-ingress
  limits on shared cells, backlog refusal of best effort, and partial-frame discard. Shared use is
  recomputed by an adder tree five cycles behind the decision. A refused cut-through copy stays
  charged for every later cell of its frame, allocated pages that no queued copy pays for count in
  the shared use from at most 16 cycles after their last copy ends until they are freed, also while
  reclaim holds a released frame back, and the design checks in every cycle that free plus uncharged
  pages never fall below the unused reservations.
- A cut-through writer whose every copy has ended (flushed, dropped or ended by its walker) stops
  storing the frame, and charges of copies ended while their writer is active come back once, when
  the writer ends.
- Per-bank free lists threaded through the link memory, with prefetched free-page caches and bump
  pointers, so no initialization pass is needed after reset.
- A bank power manager that drains the highest awake bank when the lower ones have room and wakes the
  next one on a free-page mark, write pressure or an empty allocation set. Idle awake data and link
  banks also enter light sleep, whether or not they hold cached free pages, through one light-sleep
  counter, with status registers and residency counters for both.
- Link memory with SECDED, inline correction, error counters and capture, a background scrubber that
  writes corrected entries back, and single- and double-bit error injection for test.
- Bank arbiters that give the first cell of a granted frame and scheduled-class reads priority, with
  the read data registered at each bank and again at each port.
- Egress chain walkers that free pages behind a lone copy and release frames with the head page last.
- APB4 register file with shadow and active settings, a checked commit that waits while the shared
  use, recomputed with a smaller pool or smaller reservations, does not fit, interrupts, and 48-bit
  per-queue and per-bank counters kept by the statistics unit.
- A page audit that checks every allocation, free and cache entry against a page-state memory and
  refuses double allocations and double frees, a continuous page-count audit, an epoch leak sweep that
  recovers pages left behind an uncorrectable link while traffic runs (started by software or, when
  enabled, by the block after a walk stops on an uncorrectable link), and a rebuild of a free list
  cut by an uncorrectable pop. The page state and the bank counters sit in register-file macros.
- Queue flush, one copy a cycle, with each copy's charges returned and a flushed cut-through copy no
  longer charged, and a slot of its own in every third cycle under load, so a flush of `n` copies
  ends within `4 × n + 32` cycles. Copies dropped for lack of a copy entry are counted and return
  their charges.
- An APB bridge with two request channels, so back-to-back accesses meet the wait-state limit at APB
  clocks from a quarter of the core clock to four times it.

The documents are in `doc/`: the interface specification (ports, registers, ordering rules, errors
and budgets), the design review, the top-level test plan, and the notes on the ownership models and
the formal proofs. The C register header is in `sw/`.

## Using it

You need Verilator 5, slang, Python 3.11 with cocotb 2.1, cocotbext-axi, cocotbext-apb and pytest.
`.ci/run` installs the Python packages and runs the CI targets: lint, test with coverage, coverage,
elab, formal and mutants. `make formal` also needs SymbiYosys with Yosys and bitwuzla.

| Target | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the large and small builds |
| `make test` | Unit and top-level cocotb tests on fixed seeds (the test command); `COVERAGE=1` also collects coverage |
| `make coverage` | Line, branch and cover-point coverage of the RTL from the last `make test COVERAGE=1` |
| `make elab` | Synthesis elaboration of both builds, refusing latches, loops, undriven and multiply driven nets |
| `make synth` | Synthesis of the large build at 425 MHz, slow corner, with the worst slack of every unit (not in CI) |
| `make model` | Murphi models of the page ownership protocol (not in CI) |
| `make formal` | SymbiYosys proofs of the allocator, power manager, page audit, queue unit, reclaim share and pending commit on the formal build, and a random simulation of the proof harnesses |
| `make mutants` | Planted-fault runs of the rows admitted to CI |
| `make pnr` | Synthesis, then place and route on ASAP7 to GDS at the slow and fast corners, with a check of the reports (`PNR_UNIT`, `PNR_BUILD`; not in CI) |
| `make equivalence` | Equivalence of the routed netlist of the same `PNR_UNIT` and `PNR_BUILD` with the RTL (not in CI) |
| `make netlist-reset` | The synthesized small build from unknown register values through reset, with every control output checked afterwards (not in CI) |
| `make netlist-test` | A multicast frame, a queue flush and a frame through the flushed queue on the synthesized small build (not in CI) |

The tool-specific parts of the flow are described in `tools/README.rst`.

## Layout

`make pnr` synthesizes one module with the layout constraints (`syn/pnr/ism_pnr.sdc`) and places
and routes it to GDS with the stock OpenROAD-flow-scripts on ASAP7, from one configuration
(`syn/pnr/config.mk`) for the whole block and for every unit. You choose the module with `PNR_UNIT`
(default `ism_top`) and the build with `PNR_BUILD` (default `small`), for example
`make pnr equivalence PNR_BUILD=large PNR_UNIT=ism_reclaim`. Results go to `build/pnr/<build>/<unit>/`,
with the figures of the run in `summary.txt`.

Timing is repaired at the slow corner and checked at the slow and the fast corner (`CORNERS = WC BC`).
The core clock has a period of 2,350 ps (425 MHz). The APB clock is timed at 10 ns (100 MHz), as the
interface specification gives and as synthesis does. Every input and
output has a maximum delay of 30% and a minimum delay of 5% of its clock period. The delays are given
against the clock as it reaches the registers: against a virtual clock with the expected insertion
delay of 1,000 ps until the clock tree is built, and from then on against the clock pin of a register
of the same clock at each corner. The SDC gives the reason for each timing exception: the register
bridge crossings are bounded by one period of the capturing clock and not checked for hold, and the
top-level reset inputs, whose release passes a synchronizer, are not timed. In a unit the reset input
comes from that synchronizer and is timed. The memory macros keep a halo of 10 um, and no M5 wire is
routed over their M4 pins, which the router otherwise reached with vias that broke the macros' M4
spacing. The run fails on any unrouted net, router DRC violation, antenna violation after routing, or
negative setup or hold slack at either corner. `make equivalence` then proves the routed netlist of the
same module equal to the RTL, and only a proof passes. A layout takes every core of the machine unless
you set `PNR_CORES`.

The release layout runs unit by unit at the large build, one unit under the top level at a time, and
the top level holds no logic of its own. `ism_bank` is laid out by its two modules, one bank slice
(`ism_bank_slice`, a bank with its arbiter and 14 macros, of which the unit holds 16 alike) and the
read return from every bank to every port (`ism_bank_return`), because the whole unit was 316,453
cells with 224 macros and did not finish within an hour. The small build is 515,295 cells after
synthesis (152 data-memory macros), far past the 40,000 cells up to which a block is laid out whole,
and was not laid out whole for this release.

`make netlist-reset` and `make netlist-test` run the synthesized small build, the smallest build
that keeps the memory macro mapping, in the four-state simulator from unknown register values. The
reset test holds both resets, releases them, and from the first open edge checks that `o_rx_tready`,
`o_tx_tvalid`, `o_deq_ready` (also with every request raised), `o_q_nonempty`, `o_irq`, `o_pready`
and `o_pslverr` are known, and that `ID` reads back. The forwarding test sends a multicast frame to
two ports, flushes a queue that holds one frame, and sends a frame through the flushed queue.

The tool-specific recipes and their settings are described in `tools/README.rst`.

## Results

Every figure below was measured on the large build unless the row says otherwise. The make target
names the run that measured it.

| Quantity | Target | Measured | Measured by |
|---|---|---|---|
| Cell rate each way, 64-byte frames on every port | 0.420 per cycle, no loss | 0.422 written, 0.420 read, no loss | `make test` (`test_top_line_rate_64`) |
| Cell rate each way, 65-byte frames on every port | 0.830 per cycle, no loss | 0.834 written, 0.830 read, no loss | `make test` (`test_top_line_rate_65`) |
| Data writes per stored cell | 1 | 1 | `make test` (`test_top_line_rate_64`) |
| Data reads per delivered copy of a cell | 1 | 1 | `make test` (`test_top_line_rate_64`) |
| Scheduled loss within reservation, best effort 4:1 over, 20,000 cycles | none | 0 of 279 scheduled frames lost | `make test` (`test_top_scheduled_under_overload`) |
| Scheduled first beat after a grant at an idle port | at most 20 cycles | 7 cycles worst over 277 grants under overload, 7 over 144 grants with gates opening on every port at once | `make test` (`test_top_scheduled_under_overload`, `test_top_first_beat_latency`) |
| Best-effort share with N = 1, 2, 4, 8 congested queues, alpha 1 and 1/4 | within 2% of `alpha × S / (1 + N × alpha)` | worst 0.20% over the 8 cases (8 queues, alpha 1) | `make test` (`test_top_best_effort_share_*`) |
| Awake banks at 20% load, 256-byte frames | at most 4 of 16 on average | 2.00 of 16 | `make test` (`test_top_idle_power`) |
| Step from 20% to 100% load on every port | no frame lost to wake latency | no loss, 0 cycles with no bank able to give a page | `make test` (`test_top_idle_power`) |
| Link accesses per delivered cell | at most 2 | 1.91 at 20% load, 1.79 in the step (scrub accesses counted apart) | `make test` (`test_top_idle_power`) |
| 65-byte frames from two awake banks | 0.830 per cycle, no loss | passes, no loss | `make test` (`test_top_two_bank_line_rate_65`) |
| Worst setup slack at 425 MHz, ASAP7 slow corner | 0 ps or better in every unit | -217.4 ps (admission charge returns); per unit below | `make synth` |
| Cells, registers, memory macros | | 777,367 cells, 152,400 registers, 442 macros | `make synth` |
| Area | | 1,151,667 um2, memory macros included | `make synth` |
| Scheduled loss and first beat with multicast scheduled and best-effort copies under the 4:1 overload | none lost, at most 20 cycles | 0 of 284 scheduled copies lost, worst first beat 7 cycles over 445 grants | `make test` (`test_top_multicast_under_overload`) |
| Flush of `n` copies under line-rate traffic on every port, small build | within `4 × n + 32` cycles | 1.10 and 1.36 cycles per copy for 87 and 183 copies | `make test` (`test_top_flush_rate`) |
| Back-to-back APB accesses, wait in APB cycles at `i_pclk` / `i_clk` of 1/4, 1/2, 1, 2, 4 | at most 6 APB plus 8 core cycles (9, 11, 15, 22, 38) | 4, 6, 10, 17, 33 | `make test` (`test_csr`, `test_top_apb_clocks`) |
| Reclaim's frees with the link banks loaded by walkers, chain writes, lists and the scrubber, small build | at least its share | 0.356 pages a cycle against 0.143 guaranteed | `make test` (`test_top_reclaim_share_link_load`) |
| Planted faults (mutant rows) in CI | every row killed, at most 2 waived | 55 of 55 run rows killed, none waived, row 35 proved equivalent | `make mutants` |
| Line and branch coverage of the RTL, test plan cover points | 90% each, every cover point reached | 98.2% of lines, 97.3% of branches, no exclusions; 45 of 46 cover points (`c_copy_pool_drop` is not reached at the top, see the known issues) | `make test COVERAGE=1` then `make coverage` |
| CI on a clean clone, 8 jobs | about half an hour | 16.2 minutes: lint 36 s, test with coverage 12.9 minutes (277 passed, 3 skipped by size, 2 expected failures that are listed known issues), coverage 5 s, elab 3 s, formal 7.7 minutes beside the tests, mutants 2.5 minutes | `.ci/run` |
| Page ownership models, eight runs | no error, no deadlock | no error found in any run, 14.8 minutes in all; 12 of 12 deliberate model bugs caught | `make model` |
| Allocator page ownership (free plus allocated pages equal the total, no page free and live at once), 4 banks of 8 pages | proved without bound | proved by k-induction on all four banks; with lists in use (4-entry cache) on one bank, the four-bank list proof outside CI | `make formal` |
| Power manager (minimum awake banks, allocation set, shutdown only when empty and idle), reclaim's link slot within its share, pending commit applying once use fits | proved without bound | proved (pdr, k-induction) | `make formal` |
| Page audit (double allocations and frees refused and counted, page state follows allocations and frees), queue unit (order, no copy lost or duplicated, no grant of an empty or flushing queue) | proved | bounded: audit 12 cycles (14 outside CI), queue 9 cycles | `make formal` |
| Layout of each unit at the large build (table below) | every net routed, no router DRC violation, no negative setup or hold slack at WC and BC | 7 of 13 units pass; `ism_csr`, `ism_link` and `ism_stats` fail; `ism_bank` and `ism_queue` were stopped and `ism_audit` was not run | `make pnr` |
| Layout of the whole small build | as above | stopped after 34 minutes in the hold repair of the clock tree: 697,759 cells with 152 macros after placement, 50.8% of a 1.18 mm2 core, setup -1,031 ps, hold -1,056 ps | `make pnr` |
| Routed netlist equal to the RTL | proved for every unit | proved for the 10 routed units listed below | `make equivalence` |
| Synthesized small build from unknown values through reset | every control output known after the initialization | known from the first open edge for 400 cycles, `ID` read back | `make netlist-reset` |
| Multicast frame, queue flush and a frame through the flushed queue on the synthesized small build | frames delivered whole, one copy flushed | passes | `make netlist-test` |

Worst setup slack per unit at 425 MHz from `make synth` (large build, ideal clocks, estimated wires).
Synthesis estimates that the layout would meet the clock with 79 ps to spare.

| Unit | Worst slack (ps) | Worst endpoint |
|---|---|---|
| `ism_admit` | -217 | per-port charge releases (`u_return`), then the charge loop (`u_charge`, +81) |
| `ism_queue` | -190 | head copy of a queue (`u_heads`), then the frame state (+62) |
| `ism_top` registers | -183 | owed frees of uncharged pages |
| `ism_alloc` | -129 | free-page cache of a bank |
| `ism_link` | -127 | bank fix request, then the scrubber (+4) |
| `ism_csr` | -109 | staged read data |
| `ism_egress` | -40 | walker charge-cut flag, then the stream (+55) |
| `ism_reclaim` | -6 | reclaim state |
| `ism_audit` | +15 | live-frame count, then the page-state banks (+210) |
| `ism_power` | +55 | write-pressure window position |
| `ism_stats` | +86 | counter read-modify-write |
| `ism_write_pipe` | +227 | admission stage |
| `ism_ingress` | +234 | cell count |
| `ism_bank` | +246 | light-sleep idle count |

Layout of each unit at the large build from `make pnr`, and equivalence of its routed netlist from
`make equivalence`. Cells count tap cells and leave out fill cells. Slack is in ps, setup / hold.

| Unit | Cells | Macros | Area (um2) | Utilization | Unrouted nets | Router DRC | Slow corner (WC) | Fast corner (BC) | Run time | `make pnr` | `make equivalence` |
|---|---|---|---|---|---|---|---|---|---|---|---|
| `ism_admit` | 84,372 | 0 | 10,482 | 59.1% | 0 | 0 | 95.2 / 51.0 | 898.7 / 28.9 | 173 s | pass | proved |
| `ism_alloc` | 30,745 | 0 | 3,845 | 55.1% | 0 | 0 | 156.5 / 40.6 | 562.9 / 22.5 | 84 s | pass | proved |
| `ism_csr` | 46,188 | 0 | 5,801 | 58.7% | 0 | 0 | -148.3 / 29.4 | -133.6 / 22.4 | 161 s | fail | proved |
| `ism_egress` | 12,075 | 0 | 1,588 | 57.0% | 0 | 0 | 501.3 / 33.3 | 895.5 / 14.7 | 101 s | pass | proved |
| `ism_ingress` | 10,040 | 0 | 1,353 | 55.3% | 0 | 0 | 554.7 / 27.5 | 901.6 / 14.4 | 45 s | pass | proved |
| `ism_link` | 94,400 | 16 | 62,813 | 52.7% | 0 | 0 | -46.0 / 71.9 | 398.9 / 33.1 | 289 s | fail | proved |
| `ism_power` | 3,129 | 0 | 358 | 60.2% | 0 | 0 | 742.3 / 65.9 | 1213.0 / 17.1 | 34 s | pass | proved |
| `ism_reclaim` | 1,909 | 0 | 242 | 58.0% | 0 | 0 | 841.2 / 60.2 | 893.1 / 18.3 | 38 s | pass | proved |
| `ism_write_pipe` | 54,003 | 0 | 6,751 | 60.8% | 0 | 0 | 338.1 / 38.9 | 648.6 / 25.7 | 87 s | pass | proved |
| `ism_stats` | | | | | | 756 | | | | fail, stopped at extraction | proved |
| `ism_bank` | 316,453 after the clock tree | | | | | | -4,413 / -418 after the clock tree | | stopped after 20 minutes | stopped | not run |
| `ism_queue` | 119,561 after synthesis | | | | | | | | | stopped in the floorplan | not run |
| `ism_audit` | | | | | | | | | | not run | not run |

`ism_link` was laid out with the pins on one layer a side. The other rows are from the committed
configuration. Run time is synthesis and layout, on 4 cores of a shared machine. The layouts were
made on the RTL as it stood before this release's admission, write-path, queue and walker changes,
with the APB clock at 587.5 ps, and were not run again.

## Known issues

- Timing is not met at 425 MHz. Two rounds of RTL fixes were made on the paths that `make synth`
  named (walker charge returns registered before admission, the charge loop applied a cycle later
  behind bypasses, the walker length, the allocator's lost-page count, the queue head counts, the
  cut-through fix and owed-charge searches), and every one of those paths met the clock in synthesis
  of its unit alone. With every unit in the top, `make synth` gives a worst slack of -217.4 ps
  (table above). The worst chain runs from the walkers' read requests through a data bank's
  write-ready and the write path's allocation into the allocator bank's pop, and from the walkers'
  held pages into the top level's uncharged-page count. A further round, which registered the
  uncharged-page adds and frees, split the link bank's write compares and the allocator's late pop,
  gave -105 ps, -242 ps and -392 ps in three runs of nearly the same RTL, so it was not taken into
  the block. The figures of one synthesis run move by up to a few hundred picoseconds with small RTL
  changes. Cutting the same-cycle link from walker read requests to write-ready is a design change
  that has not been made.
- `make pnr` does not pass (per-unit table above). The layouts were made on this release's RTL as it
  stood before the admission, write-path, queue and walker changes were merged, and with the APB
  clock timed at 587.5 ps, which is now 10 ns in both constraint files, as the specification gives.
  `ism_csr` failed on that APB clock, `ism_link` by 46 ps from the walker page inputs to a bank's fix
  request, and `ism_stats` with 756 router DRC violations (spacing on M4 and M5 around its
  register-file macros), after which the flow stopped at parasitic extraction. `ism_bank` was stopped
  with -4,413 ps setup after the clock tree, `ism_queue` in the floorplan, and `ism_audit` was not
  run. The whole small build was stopped after 34 minutes in the hold repair of the clock tree, with
  a hold slack of -1,056 ps at the scheduler request registers of `ism_queue`, because its input
  delays are given against the clock port and its clock tree is about a nanosecond deep. After
  placement its worst setup path ran from one copy-store macro of `ism_queue` through logic into
  another (-2,500 ps).
- The APB outputs `o_prdata`, `o_pready` and `o_pslverr` depend combinationally on `i_psel`,
  `i_penable` and `i_paddr`, for the address decode that refuses an unmapped access in its first
  cycle. This meets the 10 ns APB clock but would not meet a much faster one.
- Unit-by-unit layout leaves out the logic of `ism_top` itself and the paths between units, and
  equivalence is proved unit by unit only (a run on the whole small build used more than 11 GB within
  three minutes and was stopped). The netlist tests run on the synthesized netlist, not on a routed
  one.
- A frame released whole to reclaim, and a shared frame's head page, are counted in the shared use
  when the release reads the frame's length. The frame state holds releases while more than 8 wait
  for reclaim, so under a long reclaim backlog such pages can be outside both `Q` and `U` for more
  than the 16 cycles that the specification allows. This path has no assertion. It is the departure
  that the specification lists.
- The wait-bound assertion of a scheduled cell that waits for a page while uncharged pages wait for
  reclaim holds it to every powered-up bank and does not single out scheduled cells within their
  reservation. No test was seen to reach such a wait (`test_top_flush_reserved_queue` kept 894 pages
  free at its lowest).
- While a flush is held up by load it takes every third cycle, so grants and the enqueues that need
  the frame state keep one cycle in three for those few hundred cycles, which slows the enqueue
  backlog's drain below one copy a cycle then.
- A flush removal and a copy-pool drop in the same cycle both take effect by design (the cut queue),
  but no top-level test reaches it, because the copy pool cannot run dry with legal settings. The
  cover point `c_copy_pool_drop` is not reached at the top for the same reason; the queue unit's
  `pool_exhaustion` case drives it.
- `AUDIT_ALLOCATED` reads one more than `NUM_PAGES` for three cycles when an allocation of an
  allocated page is refused with every page allocated, because allocations count when taken and a
  refusal is taken out at its verdict. The audit's own bound assertion then fails. The formal
  harness simulation found it at 32 pages (listed in the formal notes, outside CI); no top-level
  test allocates every page and then a page twice.
- At `RECLAIM_SHARE` 1 with link light sleep on, a waiting reclaim read of a sleeping link bank is
  taken in its second cycle, after the light-sleep exit, where the share asks for the first
  (`make -C formal faults`, outside CI).
- Two new fault tests are expected failures because the ports did not reach their case:
  `test_top_page_faults_in_one_cycle` (no two page faults fall in one cycle at the ports) and
  `test_top_list_cuts_in_two_banks` (the second bank's list was not cut in this run). The register
  file's unit test drives both cases.
- A data bank takes a write in its first cycle out of light sleep, which assumes the macro allows an
  access in that cycle. A light-sleep setting of 0 also wakes a sleeping bank on the next edge.
- `STALL_CYCLES` also counts cycles in which a bank's cache is only briefly empty. The 48-bit
  counters wrap instead of saturating.
- A write that arrives in the same cycle as a best-effort read of its bank waits one cycle or goes to
  another bank, and the write turn is lost if the waiting write goes to another bank. Chain-write
  completion is tracked per ingress port, so a port with a finished store-and-forward frame is held
  back at the pick for a few cycles until its chain writes are done.
- The constraint files bound the register bridge crossings clock to clock, which is right only while
  the bridge is the only crossing. An access right after one abandoned by an APB reset waits for the
  abandoned one to finish, and that wait was not measured against the limit.
- The formal proofs of the audit (12 cycles, 14 outside CI) and the queue unit (9 cycles) are
  bounded. The queue proof takes store-and-forward frames only, and no proof covers the audit's
  rebuild and sweep, cut-through copies and writer ends in the queue, or a flush finishing within
  its bound (the harness simulation checks it). The four-bank allocator proof with lists
  (`make -C formal open`) is not in CI.
- The power manager keeps an awake-bank count output that only its unit test and proof harness read; the top level leaves it unused (`awake_count`).
- Test limits: a scrubber write-back meeting a newer write of its entry is not observable at the top.
  A flush taking effect in the same cycle as a grant cannot be forced (the cover point
  `c_flush_meets_grant` is reached by a start in the cycle of a grant). The counter storm runs on the
  small build's 6 ports, and some per-queue counters (`PEAK_DEPTH` of flowing queues, copies of
  frames with ingress errors) are checked as ranges.
