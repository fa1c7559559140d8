# Insch-MMU

Insch-MMU is the shared-buffer memory manager of a 12-port, 10 Gb/s time-sensitive Ethernet switch.
It stores frames in 64-byte pages of a shared SRAM buffer, links the pages of a frame through an
ECC-protected link memory, queues frames as copies on 96 egress queues, and hands them to a
time-aware scheduler that sits outside the block. Everything runs in one core clock (425 MHz target
on ASAP7) except the APB register slave.

Release 1.0 is not reached. Every feature of the requirements is in the RTL and tested at the top
level, and the known issues at the end hold no data corruption or hang, but these release criteria
are not met: `make synth` of the whole block misses the clock before repair in three units (by 148.3
ps at most), the routed units timed together miss the clock at the slow corner
(`make pnr-assembled`, -299.5 ps on the worst path from one unit into another, and more through the
unbuffered glue of the bank wrapper), only one of the 12 walkers and one of the 16 bank slices is
laid out, and several registers wider than 256 bits in admission, the queue unit, the settings
check and the bank unit are still clocked in cycles where they do not change. A layout of the whole
small build was not run. The known issues give each with its figure.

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
  charged for every later cell of its frame that the writer stores, allocated pages that no queued copy pays for count in
  the shared use from at most `NUM_PORTS + 9 + ⌈(NUM_PORTS + 2) / 2⌉` cycles (28 in the large build,
  19 in the small) after their last copy's charges return until they are freed, also while reclaim
  holds a released frame back, and the design checks in every cycle that free plus uncharged pages
  never fall below the unused reservations.
- A cut-through copy that ends while its writer is active (flushed, dropped or ended by its walker)
  returns its charges when the cut reaches admission, within 7 to `NUM_PORTS + 10 +
  ⌈(NUM_PORTS + 2) / 2⌉` cycles of its end by source, so its reservation is free for the next frame
  long before a jumbo frame ends. A writer whose every copy has ended stops storing the frame, and
  its pages count in the shared use from the cut.
- Per-bank free lists threaded through the link memory, with prefetched free-page caches and bump
  pointers, so no initialization pass is needed after reset.
- A bank power manager that drains the highest awake bank when the lower ones have room and wakes the
  next one on a free-page mark, write pressure or an empty allocation set. Idle awake data and link
  banks also enter light sleep, whether or not they hold cached free pages, through one light-sleep
  counter, with status registers and residency counters for both. The reference flow's memory macros
  have no light-sleep, shutdown or retention pins, so the mapped wrapper only blocks their chip enable,
  and no SRAM of the synthesized or routed netlist enters a low-power state. A production macro
  mapping must add the macro's sleep and shutdown pins, a wake time within `LIGHT_SLEEP_WAKE` and a
  power-up time within `WAKE_LATENCY`.
- Link memory with SECDED, inline correction, error counters and capture, a background scrubber that
  writes corrected entries back, and single- and double-bit error injection for test.
- Bank arbiters that give the first cell of a granted frame and scheduled-class reads priority, with
  the read data registered at each bank, again in each group of three ports, and at each port.
- Egress chain walkers that free pages behind a lone copy and release frames with the head page last.
- A frame state kept in two parts at the head page: a writer's part (copies enqueued and the writer's
  flag) written by the enqueue and the writer end, and a readers' part (copies ended and the lone
  flag) written by finishes, flushes and drops, each in three copies of two-port register files so
  that grants, the writer's port and the readers' port read their own. It takes a grant, a writer
  operation and a readers' operation every cycle, so line-rate cut-through and multicast traffic
  (about 1.7 operations a cycle) pass through it, and it never waits for reclaim: the sources that
  could add releases are held while reclaim's backlog is at its mark.
- Input slots before the data-bank and link-bank arbiters, so the readies and busy flags of the bank
  and link units come from registers.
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
| `make model` | Murphi models of the page ownership protocol and of the frame-state and free-list pipelines, checked by `rumur` (not in CI) |
| `make formal` | SymbiYosys proofs of the allocator, power manager, page audit, queue unit, reclaim share and pending commit on the formal build, and a random simulation of the proof harnesses |
| `make mutants` | Planted-fault runs of the rows admitted to CI |
| `make pnr` | Synthesis, then place and route on ASAP7 to GDS at the slow and fast corners, with a check of the reports (`PNR_UNIT`, `PNR_BUILD`; not in CI) |
| `make equivalence` | Equivalence of the routed netlist of the same `PNR_UNIT` and `PNR_BUILD` with the RTL (not in CI) |
| `make equivalence-reference` | The RTL reference of the same `PNR_UNIT` and `PNR_BUILD` alone, refused if it holds an unknown value (not in CI) |
| `make pnr-assembled` | The routed units of the large build timed together under the top level at both corners (not in CI) |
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
same module equal to the RTL, and only a proof passes. No unknown value of the RTL may take any value
in the proof, so the check refuses an RTL whose reference holds one: an unknown constant or case
default, a case that relies on `unique` or `priority` to be full, or an index that can pass the end of
its array. `make equivalence-reference` checks the reference of one unit for these in a few seconds,
without a layout. A layout takes every core of the machine unless
you set `PNR_CORES`.

The release layout runs unit by unit at the large build, one unit under the top level at a time.
The top level's own logic, its reset synchronizers and the bank wrapper (6,717 cells) are not laid
out. `ism_bank` is laid out by one bank slice (`ism_bank_slice` with `BANK` 0, a bank with its
arbiter and 14 macros, of which the unit holds 16 that differ only in the bank number they compare)
and one port group of the read return (`ism_bank_return_group`, a copy of every bank register routed
to three ports, of which the unit holds 4 alike), and `ism_egress` by the walker of port 0 (the 12
differ in the port number they select), because the whole unit was 316,453 cells with 224 macros
and did not finish within an hour. The small build is 515,295 cells after
synthesis (152 data-memory macros), far past the 40,000 cells up to which a block is laid out whole,
and was not laid out whole for this release.

`make pnr-assembled` times the routed units of the large build together under `ism_top`, at the slow
and the fast corner. Synthesis builds the glue (the top level's own logic, its reset synchronizers
and the bank wrapper) with every laid-out module as a black box. The router's timer then links each
unit's routed netlist beneath it, reads the unit's parasitics onto every instance and times the
layout constraints of the top level. The units have their own clock trees and the top level has
none, so each unit's clock pin takes the latency that brings the mean insertion delay of its tree to
that of the latest unit (`ism_queue`, 762 ps at WC and 453 ps at BC), as a balancing top-level tree
would, and the glue registers and port delays take that latency too. What is left between two units
is the spread of each unit's own tree around its mean, up to 211 ps. The glue cells are not placed
and not buffered, and the top-level nets have no parasitics. On a net that crosses a unit pin, only
the wire capacitance on each side is counted, not the wire delay between the units. Walkers 1 to 11
and bank slices 1 to 15 are timed with the routed netlists of walker 0 and slice 0. The figures go
to `build/pnr/large/assembled/summary.txt`, and the target fails on any negative slack.

`make netlist-reset` and `make netlist-test` run the synthesized small build, the smallest build
that keeps the memory macro mapping, in the four-state simulator from unknown register values. The
reset test holds both resets, releases them, and from the first open edge checks that `o_rx_tready`,
`o_tx_tvalid`, `o_deq_ready` (also with every request raised), `o_q_nonempty`, `o_irq`, `o_pready`
and `o_pslverr` are known, and that `ID` reads back. The forwarding test sends a multicast frame to
two ports, flushes a queue that holds one frame, and sends a frame through the flushed queue.

The tool-specific recipes and their settings are described in `tools/README.rst`.

## Results

Every figure below was measured on the large build unless the row says otherwise. The make target
names the run that measured it. `.ci/run`, `make synth`, `make model`, `make equivalence` of every
routed unit and the two netlist tests were run on this release's RTL. `make pnr` ran on RTL that
differs from it only in simulation-only code and whitespace, as the layout table says. A layout of
the whole small build was not run.

| Quantity | Target | Measured | Measured by |
|---|---|---|---|
| Cell rate each way, 64-byte frames on every port | 0.420 per cycle, no loss | 0.422 written, 0.420 read, no loss | `make test` (`test_top_line_rate_64`) |
| Cell rate each way, 65-byte frames on every port | 0.830 per cycle, no loss | 0.834 written, 0.830 read, no loss | `make test` (`test_top_line_rate_65`) |
| Data writes per stored cell | 1 | 1 | `make test` (`test_top_line_rate_64`) |
| Data reads per delivered copy of a cell | 1 | 1 | `make test` (`test_top_line_rate_64`) |
| Scheduled loss within reservation, best effort 4:1 over, 20,000 cycles | none | 0 of 279 scheduled frames lost | `make test` (`test_top_scheduled_under_overload`) |
| Scheduled first beat after a grant at an idle port | at most 20 cycles | 9 cycles worst over 277 grants under overload, 9 over 144 grants with gates opening on every port at once | `make test` (`test_top_scheduled_under_overload`, `test_top_first_beat_latency`) |
| Best-effort share with N = 1, 2, 4, 8 congested queues, alpha 1 and 1/4 | within 2% of `alpha × S / (1 + N × alpha)` | worst 0.17% over the 8 cases (8 queues, alpha 1) | `make test` (`test_top_best_effort_share_*`) |
| Awake banks at 20% load, 256-byte frames | at most 4 of 16 on average | 2.00 of 16 | `make test` (`test_top_idle_power`) |
| Step from 20% to 100% load on every port | no frame lost to wake latency | no loss, 0 cycles with no bank able to give a page | `make test` (`test_top_idle_power`) |
| Link accesses per delivered cell | at most 2 | 1.995 at 20% load, 1.775 in the step (scrub accesses counted apart) | `make test` (`test_top_idle_power`) |
| 65-byte frames from two awake banks | 0.830 per cycle, no loss | 0.835 written, 0.830 read, no loss | `make test` (`test_top_two_bank_line_rate_65`) |
| Line rate through the frame state, large build: 65-byte cut-through frames on every port | 0.830 cells a cycle each way, no loss, at most 2 link accesses a delivered cell | 0.832 in, 0.830 out, no loss, 1.07 link accesses a cell, 1.66 frame-state operations a cycle | `make test` (`test_top_line_rate_shared[cut_through_65]`) |
| Line rate through the frame state, large build: 64-byte frames to two egress ports, and broadcast | 0.420 cells a cycle out | 0.420 out for both, 1.05 and 0.88 frame-state operations a cycle | `make test` (`test_top_line_rate_shared[multicast_64]`, `[broadcast_64]`) |
| Line rate through the frame state, large build: 65-byte cut-through broadcast, and cut-through multicast with a busy queue flushed every 600 cycles | 0.830 out, scaled to the copies delivered | 0.831 out; 0.416 in and 0.803 out against 0.415 and 0.801 outside the flushes | `make test` (`test_top_line_rate_shared[broadcast_65_cut_through]`, `[flush_mix]`) |
| Frame-state accesses per memory copy per cycle in those tests | at most 1 read and 1 write | at most 1 and 1 in every copy | `make test` (`test_top_line_rate_shared`) |
| 65-byte cut-through frames to two egress ports each at line rate, large build | 0.830 out, every released frame in the shared use within 28 cycles of its last charge return | 0.416 in, 0.830 out, no loss; worst 14 cycles over the 2,604 of 2,807 released frames counted more than 1,024 cycles before the end of the run | `make test` (`test_top_line_rate_shared[multicast_65_cut_through]`) |
| Worst setup slack at 425 MHz, ASAP7 slow corner, before repair | 0 ps or better in every unit | -148.3 ps (the cut queue of `ism_queue`); three units miss, per unit below | `make synth` |
| Setup slack at 425 MHz estimated after repair | 0 ps or better | +11 ps, met | `make synth` |
| Cells, registers, memory macros | | 880,852 cells, 205,321 registers, 682 macros | `make synth` |
| Area | | 1,192,150 um2, memory macros included | `make synth` |
| Scheduled loss and first beat with multicast scheduled and best-effort copies under the 4:1 overload | none lost, at most 20 cycles | 0 of 284 scheduled copies lost, worst first beat 9 cycles over 458 grants | `make test` (`test_top_multicast_under_overload`) |
| Flush of `n` copies under line-rate traffic on every port, small build | within `4 × n + 32` cycles | 1.10 and 1.37 cycles per copy for 87 and 183 copies, 2.27 and 2.66 with a grant backlog on every port for 64 and 161 copies | `make test` (`test_top_flush_rate`) |
| Back-to-back APB accesses, wait in APB cycles at `i_pclk` / `i_clk` of 1/4, 1/2, 1, 2, 4 | at most 6 APB plus 8 core cycles (9, 11, 15, 22, 38) | 4, 6, 10, 17, 33 | `make test` (`test_csr`, `test_top_apb_clocks`) |
| Reclaim's frees with the link banks loaded by walkers, chain writes, lists and the scrubber, small build | at least its share | 0.275 pages a cycle against 0.143 guaranteed | `make test` (`test_top_reclaim_share_link_load`) |
| Planted faults (mutant rows) in CI | every row killed, at most 2 waived | every row run in CI killed (55 of 55), none waived, row 35 proved equivalent on this release's admission RTL | `make mutants` |
| Line and branch coverage of the RTL, test plan cover points | 90% each, every cover point reached | 98.5% of lines, 98.2% of branches, no exclusions, 45 of 46 cover points; `c_power_wake_by_empty_set` is a listed known miss | `make test COVERAGE=1` then `make coverage` |
| CI on a clean clone, 8 jobs | about half an hour | passed in 2,970 s on a clean clone with an empty home folder, with `c_power_wake_by_empty_set` listed as a known miss (383 tests passed, 4 skipped, 1 expected failure; lint, coverage, elab, formal and mutants passed). `test_top_page_stall_full` was added after that run and passed alone | `.ci/run` |
| Page ownership models, with the two-part frame-state pipeline | no error, no deadlock, each run under five minutes | no error in any of the 9 runs of `make model`, with two verifier threads on a machine at a load average of about 10. The longest run took 136 s (`pipeline_frame_state_pair`, 1,206,604 states, 2,764,595 rules fired) and the next 126 s (`ownership_link_sweep_f1`, 4,695,076 states, 19,420,144 rules fired). The whole `make model` took 13.8 minutes, and no run was cut down. `make -C model mutants` caught all 22 deliberate model bugs | `make model` |
| Allocator page ownership (free plus allocated pages equal the total, no page free and live at once), 4 banks of 8 pages | proved without bound | proved by k-induction on all four banks; with lists in use (4-entry cache) on one bank, the four-bank list proof outside CI | `make formal` |
| Power manager (minimum awake banks, allocation set, shutdown only when empty and idle), reclaim's link slot within its share, also at a share of 1 with light sleep, pending commit applying once the recomputed use fits | proved without bound | proved (pdr, k-induction) | `make formal` |
| Page audit (double allocations and frees refused and counted, page state follows allocations and frees), queue unit (order, no copy lost or duplicated, no grant of an empty or flushing queue, and, under the writer rules that the harness assumes, the exported length of a bound head and the cut mark of a grant refused under its writer) | proved | bounded: audit 12 cycles (14 outside CI), queue 9 cycles | `make formal` |
| Layout of each unit at the large build (table below), `ism_bank` by its slice and one read-return group | every net routed, no router DRC violation, no negative setup or hold slack at WC and BC | unmet for the block: 14 of 14 modules pass their own layout with the committed configuration, on this release's RTL but for simulation-only code and whitespace, but each unit's ports are timed against a budget of 30% of the period outside on each side, the assembled units miss setup at WC (next row), and only walker 0 and bank slice 0 of their kinds are laid out | `make pnr` |
| Assembled routed units of the large build, worst slack | no negative setup or hold slack at WC and BC | missed at WC: setup -2,368.7 ps through the unbuffered glue of the bank wrapper and -299.5 ps from one unit into another, hold +37.1 ps; BC setup +592.1 ps, hold +14.0 ps | `make pnr-assembled` |
| Layout of the whole small build | as above | not run for this release | `make pnr` |
| Routed netlist equal to the RTL | proved for every unit | proved for the 14 routed netlists of the layout table against this release's RTL, with no freedom for an unknown value of the reference | `make equivalence` |
| Synthesized small build from unknown values through reset | every control output known after the initialization | every control output known from the first open edge, `ID` read back, passed at cycle 466 | `make netlist-reset` |
| Multicast frame, queue flush and a frame through the flushed queue on the synthesized small build | frames delivered whole, one copy flushed | both copies and the frame through the flushed queue delivered whole, one copy flushed, passed at cycle 248 | `make netlist-test` |

Worst setup slack per unit at 425 MHz from `make synth` (large build, ideal clocks, estimated wires),
measured twice in this release: on the release RTL (594 s at two threads on an idle machine), and
on the RTL before the queue unit's decode of the granted port for the refusal check, which changed
`ism_queue` alone (1,677 s at three threads beside the layouts). Synthesis estimates that the
layout would meet the clock with 11 and 44 ps to spare. The slack before repair of a path that
synthesis does not see as critical moves from run to run by up to about 200 ps, as the two runs
show on paths that the queue change does not touch.

| Unit | Release RTL (ps) | Earlier run (ps) | Worst endpoint on the release RTL |
|---|---|---|---|
| `ism_queue` | -148.3 | -68.6 | cut queue entries, from the register of a walker's cut; the earlier run's was the export copy of a queue head |
| `ism_audit` | -142.2 | -50.6 | live-page count, from the write path's allocation |
| `ism_alloc` | -115.7 | -12.6 | free count, from the write path's allocation |
| `ism_csr` | +20.3 | +131.4 | uncorrectable link error count |
| `ism_link` | +39.5 | +177.0 | coded request queue of a bank |
| `ism_admit` | +62.2 | +95.8 | charge loop |
| `ism_egress` | +164.8 | +147.9 | walker's held-page count |
| `ism_stats` | +213.6 | +369.9 | counter memory of the link events |
| `ism_ingress` | +291.3 | +380.9 | cell count |
| `ism_write_pipe` | +338.1 | +400.7 | admission stage |
| `ism_bank` | +347.0 | +207.1 | round-robin mask of a bank arbiter |
| `ism_power` | +659.3 | +615.9 | allocation set |
| `ism_reclaim` | +750.2 | +791.5 | state |

Synthesis keeps the platform's integrated clock gate for the 338 clock gates of the design, which
the platform's list of cells kept out of synthesis otherwise holds, and warns that it does so.

Layout of each unit at the large build from `make pnr`, and equivalence of its routed netlist from
`make equivalence`, with the committed configuration and nothing on the make line but `PNR_CORES`.
Thirteen units were laid out on this release's RTL before the queue unit's decode of the granted
port for the refusal check, which changes `ism_queue` alone, and `ism_queue` after it. The release
RTL differs from the RTL of each layout only in simulation-only code and whitespace, and every routed
netlist was proved equal to the release RTL, with no freedom for an unknown value of the reference.
Cells count tap cells and hold buffers and leave out fill cells. Slack is in ps, setup / hold. Run
time is synthesis plus layout, on 2 cores (6 for `ism_queue`) of a machine loaded one and a half to
two times over.

| Unit | Cells | Macros | Area (um2) | Utilization | Unrouted nets | Router DRC | Antenna | Slow corner (WC) | Fast corner (BC) | Run time | `make pnr` | `make equivalence` |
|---|---|---|---|---|---|---|---|---|---|---|---|---|
| `ism_admit` | 102,899 | 0 | 13,183 | 57.4% | 0 | 0 | 0 | 75.0 / 58.9 | 899.5 / 23.3 | 48 + 857 s | pass | proved |
| `ism_alloc` | 39,832 | 0 | 4,777 | 61.8% | 0 | 0 | 0 | 216.8 / 74.4 | 732.8 / 17.7 | 9 + 153 s | pass | proved |
| `ism_audit` | 68,333 | 96 | 21,098 | 53.4% | 0 | 0 | 0 | 148.0 / 61.6 | 555.5 / 19.9 | 17 + 319 s | pass | proved |
| `ism_bank_slice` (one of 16) | 36,267 | 14 | 49,130 | 30.9% | 0 | 0 | 0 | 162.4 / 37.0 | 540.1 / 10.5 | 1 + 177 s | pass | proved |
| `ism_bank_return_group` (one of 4) | 47,176 | 0 | 6,438 | 69.5% | 0 | 0 | 0 | 1,255.9 / 82.9 | 1,469.0 / 13.5 | 15 + 339 s | pass | proved |
| `ism_csr` | 86,246 | 0 | 9,567 | 67.9% | 0 | 0 | 0 | 145.2 / 63.7 | 696.8 / 21.5 | 93 + 858 s | pass | proved |
| `ism_egress` (one of 12) | 14,131 | 0 | 1,780 | 59.7% | 0 | 0 | 0 | 441.2 / 61.5 | 713.7 / 19.0 | 4 + 165 s | pass | proved |
| `ism_ingress` (one of 12) | 13,936 | 0 | 1,673 | 66.0% | 0 | 0 | 0 | 599.2 / 82.9 | 825.8 / 20.9 | 2 + 73 s | pass | proved |
| `ism_link` | 90,595 | 16 | 62,966 | 51.8% | 0 | 0 | 0 | 506.7 / 94.1 | 1,063.3 / 44.6 | 66 + 936 s | pass | proved |
| `ism_power` | 3,636 | 0 | 400 | 66.8% | 0 | 0 | 0 | 162.8 / 64.9 | 549.7 / 22.3 | 1 + 53 s | pass | proved |
| `ism_queue` | 418,234 | 336 | 279,079 | 31.2% | 0 | 0 | 0 | 179.8 / 54.8 | 550.2 / 15.9 | 73 + 1,528 s | pass | proved |
| `ism_reclaim` | 2,153 | 0 | 259 | 60.8% | 0 | 0 | 0 | 825.9 / 57.1 | 885.9 / 21.2 | 1 + 66 s | pass | proved |
| `ism_stats` | 68,992 | 10 | 11,228 | 53.0% | 0 | 0 | 0 | 766.8 / 54.7 | 1,234.7 / 14.0 | 50 + 680 s | pass | proved |
| `ism_write_pipe` | 90,147 | 0 | 10,123 | 74.3% | 0 | 0 | 0 | 168.5 / 66.9 | 563.8 / 15.0 | 12 + 271 s | pass | proved |

The layout configuration sets utilization and halo for `ism_queue`, utilization for
`ism_bank_slice` and the hold margin of 50 ps for `ism_link` by the design name. With the defaults,
`ism_queue` failed global routing (congestion up to 427% between its copy-store macros, when it held
96 macros), the macros of `ism_bank_slice` with their halos did not fit the core, and `ism_link`
missed hold at the fast corner by 1.5 ps. The read return of `ism_bank` is split into four groups of
three ports, each with its own register of every bank's read data, because the whole return did not
finish detailed routing with the port delays given at the registers (1,639 violations after 55
minutes). The router reported short circuits on M5 that it does not
count, 8 in `ism_audit`, 4 in `ism_bank_slice` and 51 in `ism_queue`. The router's DRC check of each
final layout lists exactly these, each between a supply stripe and the M5 routing blockage over a
macro's pin column, and the final DEF holds no blockage, so none of them is drawn.

## Known issues

None of the issues below corrupts data or hangs the block.

- The routed units timed together miss 425 MHz at the slow corner (`make pnr-assembled`), with a
  worst setup slack of -2,368.7 ps. Hold at WC (+37.1 ps) and both checks at BC (setup +592.1 ps,
  hold +14.0 ps) are met. The two worst misses run through glue nets of the bank wrapper that feed
  all 16 slices from one cell: the shared write data into the slices' macros (-2,369.0 ps), and the
  head priority through a slice arbiter into the busy flags (-1,091.0 ps). The glue is synthesized
  without the loads of the unit inputs and has no buffers, which a layout of the wrapper would add.
  The misses between units are paths that take more than the share of the period that the port
  budgets of 30% leave: the write pipeline's allocation into the audit's live-page count (-299.5
  ps) and into the allocator's free count (-188.6 ps), a slice arbiter's write-asleep flag into the
  same two (-162.6 and -17.3 ps), and the cut-through notice of `ism_queue` through a walker and
  back into the queue (-2.9 ps). No budget derived from each port's partner was set. The
  assembled timing counts no wire delay between units and stands for the top-level clock tree by a
  latency at each unit's clock pin, so up to 211 ps of each unit's own spread is left as skew.
- Only the walker of port 0 and the bank slice of bank 0 are laid out and proved equal to the RTL.
  The other 11 walkers and 15 slices differ from them in the notice bits they select and the bank
  number they compare (a few cells in synthesis), and were neither laid out nor proved. The
  assembled timing times them with the netlists of walker 0 and slice 0.
- `make synth` of the whole large build misses 425 MHz before repair in three units, by 148.3 ps at
  most on the release RTL, and its estimate after repair meets the clock with 11 ps to spare
  (per-unit table above). The failing paths are the cut queue of `ism_queue` (its entries, from the
  register of a walker's cut), and the write path's allocation into the audit's live-page count and
  into the allocator's free count, both of which cross from one unit into another. The same three
  paths missed by 56.5, 50.6 and 12.6 ps in the earlier run of this release, whose worst endpoint was
  the export copy of a queue head (-68.6 ps), so the slack before repair of such paths moves by about
  100 ps between runs (by up to about 200 ps in earlier releases).
  No RTL change was made to them in this release.
- A walker reports a held page's free (`o_held_free`) from a register, a cycle after the allocator
  takes it, and shows idle only after that, so a lone walker whose last free was a held page takes
  its next grant one cycle later. A free verdict that meets a full cache in the cycle of a pop of
  that bank goes to a list, because the pop is left out of the cache room check for timing.
- The four-bank allocator proof keeps a page in a free input slot live until its grant and checks the
  slot contents apart from the bank places. The order in which a slot hands over its frees is checked
  in simulation only (`a_slot_order`), and no proof covers the drain flag of the free sources or the
  lost count, which a bank now forms in the cycle after a list cut.
- The small build was not laid out whole, and equivalence is proved unit by unit only (a run on the
  whole small build used more than 11 GB within three minutes and was stopped). The netlist tests
  run on the synthesized netlist, not on a routed one.
- The released-frame bound of the specification (28 cycles in the large build, 19 in the small)
  does not hold for the head page of a frame that a lone walker ends, which the specification gives
  as an exception. The walker raises its finish only after the pages behind it have passed the
  allocator's free port, which has no fixed wait, so that page stays outside both the charges and
  `U` from the walker's last beat until the bound after its finish. The testbench checks such a
  frame from its finish and reports its gap from the charge return, which was at most 16 cycles in
  the tests run (`test_top_line_rate_shared[flush_mix]`), so no longer wait was seen.
- The testbench judges each released frame's gap 1,024 cycles after its count, so that a charge
  return after the count is seen, and does not judge the frames counted in the last 1,024 cycles of
  a run.
- The bound also takes a walker's finish register in the queue unit as empty when the finish is
  raised. A walker's next finish waits there while its previous one waits at the readers' port, so
  a very short next copy could be counted later than the bound (found by reasoning). The queue
  unit's assertion counts from the cycle the finish is raised and was not seen to fail.
- The every-cycle check of the third invariant sees a scheduled copy's reservation back when its
  charges return, while the copy's pages are still outside `U` for up to the released-frame bound.
  With the commit margin fully used (sum of reservations plus `SHARED_SIZE` at `NUM_PAGES` − 512) and
  the shared pool full, released scheduled frames of more than about 470 pages together in that
  window (two 256-cell frames ending on two ports in the same cycles) would make the check fail
  (found by reasoning, not tested).
- A cut that reaches admission after its frame's last cell was decided returns its charges at the
  writer end, as before, and that end can wait at the release hold, so those charges have no time
  bound. Cuts that take effect still send a zero charge at the writer end, which takes a
  charge-return slot, and a walker's cut waits a cycle more for each flush removal of a bound copy
  in the cycles before it, while the cut queue is short of room.
- The pages of a frame left with no paying copy by a cut leave `U` at the writer-end notice and come
  back with the release count, within the released-frame bound. After a lone walker's broken walk,
  the pages the writer stores before the cut reaches admission are in neither `Q` nor `U` until the
  writer end (found by reading, not tested).
- A commit that lowers nothing applies at once, also when the shared use is above the new
  `SHARED_SIZE` by the overshoot that the delayed shared use allows. A pending commit can be applied
  by a recompute pass that started two cycles before the commit went pending, so cells admitted to
  the first two queues in those cycles are not in the use that applies it, which the commit margin
  covers (found by reading, not tested). A pending commit may never apply under steady load, and
  `COMMIT.CANCEL` is then the way out. While a commit is pending, the design checks the third
  invariant against the smaller of the old and new reservations.
- The wait-bound assertion of a scheduled cell that waits for a page while uncharged pages wait for
  reclaim holds it to every powered-up bank and does not single out scheduled cells within their
  reservation. No test was seen to reach such a wait (`test_top_flush_reserved_queue` kept 894 pages
  free at its lowest).
- While a flush is held up by load it takes every third cycle, so grants and the enqueues that need
  the frame state keep one cycle in three for those few hundred cycles, which slows the enqueue
  backlog's drain below one copy a cycle then.
- A flush removal and a copy-pool drop in the same cycle both take effect by design (the cut queue),
  but no top-level test reaches it, because settings that a commit accepts never run the copy pool
  dry. The cover point `c_copy_pool_drop` is reached by the queue unit's `pool_exhaustion` case.
- The frame state takes 192 register-file macros in `ism_queue` (three copies of each part, 32
  macros a copy), where the single record took 28, and the unit held 256 macros in its layout. The
  writer's part now also keeps each frame's cells, so its words grow from 40 to 112 bits in the
  large build, and by the register-file wrapper's mapping it takes 64 macros a copy instead of 32.
  The 16 descriptor macros, which nothing reads now, are gone, so the unit holds 336 macros by that
  count, and its layout passes at 31% utilization with them.
- The end write of a cut-through frame's descriptor still holds back, in the same memory macro, the
  placement of a first copy, although the descriptor is no longer stored.
- The copies of the bank read registers in the read-return groups of `ism_bank` (32,768 flops) are
  clocked only when their bank returns a read to the group, through 64 clock gates, but the bank
  read registers of the slices (8,192 flops), the port read registers of the groups (6,144) and the
  shared write data register (512) are still clocked in every cycle (Power notes of the
  specification). With a gate of its own, each group's copy stays a register of its own in
  `make synth`, which merged the four groups' copies into one while they were loaded in every
  cycle, so the whole large build has about 24,600 more registers than before.
- The gated copy takes the bank register's value on the gated clock's edge, and synthesis
  elaboration (`make elab`) warns that this races in simulation and in the cells. In the cells the
  clock tree and hold repair of the layout cover it (the group's layout meets hold at both corners).
  The bank unit tests check every returned word on the simulator of `make test`, and the bank unit
  was not run on the four-state simulator with the gate.
- The layout of `ism_bank` is proved unit by unit: the wires from each bank's read register to the
  four return groups are timed by the port budgets of the two modules and by the assembled timing,
  which counts no wire delay between them, and the wrapper that holds the groups was not laid out.
- Registers over 256 bits that are still clocked in cycles where they do not change: the admission
  unit's per-queue depth accounts (1,536 bits), the levels of its two use trees (2,231 and 299, 2,208
  and 276 bits), its thresholds (368 bits) and its registered walker returns (348 bits), the queue
  unit's head counts (1,536 bits) and the settings check's reservation sum level (552 bits). The
  admission settings, the admission queue release sums and the statistics deltas are clocked through
  clock gates.
- The elaboration check warns that the new clock gates take their enables from registers of the
  same clock, which it reads as a race in simulation. The gate's latch holds the enable while the
  clock is high, and the unit tests of the admission and statistics units pass on Verilator, but no
  four-state simulation of these gates was run.
- While reclaim's backlog is at its mark, grants of shared copies, flush removals, enqueues that need
  the frame state and writer ends wait, so multicast egress slows to reclaim's pace then.
- The released-frame tests leave out of their low bound on `SHARED_USE` the pages that only the
  copies of a running flush (and of one done within the released-frame bound) pay for, because the
  bound runs from each removal, which the testbench cannot see.
- No data or link macro takes an access within `LIGHT_SLEEP_WAKE` cycles (1 by default) after
  light sleep ends, whatever ended it. A data bank in light sleep is no longer ready for writes, but
  the write path still ranks it by its cached pages, and when it ranks first a write waits up to
  `LIGHT_SLEEP_WAKE + 1` cycles for it, also while another bank is ready. Taking the next ready bank
  instead would leave the fuller cache idle and send its frees through the free list. That wait
  does not count as bank-slot pressure. A link access, and a reclaim read with `RECLAIM_SHARE` at 1, that finds its bank in
  light sleep takes `LIGHT_SLEEP_WAKE - 1` cycles longer. The reclaim-share proofs and harness
  simulation (`make formal`) pass at the default of 1, but the harness simulation failed (a reclaim
  read waited 2 cycles at a share of 1) while the link waited one cycle more than it now does, so a
  build with a wake time of 2 or more is expected to miss the reclaim share with light sleep.
  The path from the bank choice to the write's fire in `ism_write_alloc` meets the clock in
  `make synth` and in the write pipeline's layout.
- The cover point `c_power_wake_by_empty_set` (a bank wake forced by a cell that finds no free
  page in the awake set) is not reached and is listed as a known miss of `make coverage`. The
  allocation set now counts as exhausted only when no awake, non-draining bank holds a free page,
  where before a cache that was empty for a cycle counted, which is how the tests reached it. The
  wake mark must be at least 0.83 × (`WAKE_LATENCY` + 32), so the free-page wake starts before the
  awake banks run dry, and a cell that waits does so while that wake is under way, when a request
  starts no other wake. `test_top_page_stall_full` fills every awake bank and checks the stall, its
  count and its interrupt, but the wake that ends its wait is the free-page one. A bank under a
  free-list rebuild, whose pages count toward the wake mark but give none, might reach the point,
  which was not tried.
- The 48-bit counters wrap instead of saturating.
- Chain writes give way in their link bank to reads of scheduled walkers and complete in one order
  over all banks, so while scheduled walkers keep a link bank busy, the enqueue of a frame and the
  refresh of a cut-through copy's export wait with no fixed bound. The specification names this
  wait in its enqueue and export times. Waits of 19 cycles on the large build and 37 on the small
  one were seen at the start of traffic with two banks awake, in a probe run outside the
  repository.
- The scrubber skips a bank while it drains, so a draining bank's link entries are not scrubbed
  until it is awake again.
- The APB slave takes the assertion of its reset on `i_pclk`, one edge after the reset input falls,
  so the first access after an APB reset waits one `i_pclk` cycle longer. The core reset still
  asserts at once, so a core reset that falls within the setup window of an `i_clk` edge can reach
  the core's registers at different edges (found by reasoning). Every core register is reset at the
  next edge, and no test shows an effect at the ports.
- A frame is held to the maximum length in force at its first beat, lowered by a later commit but
  never raised, so a commit that raises a port's maximum applies from the next frame only.
- The charge loop of admission now also reduces the copies that take a cell before it updates the
  accounts. That path meets the clock with 62.2 ps to spare in `make synth` (the admission unit's
  worst endpoint) and in the admission unit's layout.
- A write that arrives in the same cycle as a best-effort read of its bank waits one cycle or goes to
  another bank, and the write turn is lost if the waiting write goes to another bank. Chain-write
  completion is tracked per ingress port, so a port with a finished store-and-forward frame is held
  back at the pick for a few cycles until its chain writes are done.
- The APB outputs `o_prdata`, `o_pready` and `o_pslverr` depend combinationally on `i_psel`,
  `i_penable` and `i_paddr`, for the address decode that refuses an unmapped access in its first
  cycle. This meets the 10 ns APB clock but would not meet a much faster one.
- The constraint files bound the register bridge crossings clock to clock, which is right only while
  the bridge is the only crossing. An access right after one abandoned by an APB reset waits for the
  abandoned one to finish, and that wait was not measured against the limit.
- The port minimum delays of 5% need hold buffers on short port paths at the fast corner once the
  delays are given at the registers (26,877 in `ism_write_pipe` and 21,068 in `ism_csr`). The ports of
  a unit are timed against one register of each clock, so they can be off by the skew of the clock
  tree (211 ps in `ism_queue`).
- The formal proofs of the audit (12 cycles, 14 outside CI) and the queue unit (9 cycles) are
  bounded. The queue proof takes cut-through frames, writer states, frame limits and writer ends under
  writer rules found by reading the write pipeline, but cannot fill the release output and ties off
  walker cuts and aborted and lone finishes. No proof covers the audit's rebuild and sweep or a
  flush finishing within its bound (the harness simulation checks it). The queue proof took 239 s,
  against 124 s before it took the writer inputs, both under load. The four-bank
  allocator proof with lists (`make -C formal open`) is not in CI and was not run on the RTL with
  the free input slots.
- `test_top_page_faults_in_one_cycle` is an expected failure. The allocator checks a free at its
  grant, one a cycle, as the specification states, and no observation point shows that grant (`free_valid`
  with `free_ready` is the source's slot taking the free), while a refused allocation shows at no
  observation point. So no top-level test can see whether faults fell in one cycle, or whether
  `PAGE_CAPTURE` then takes a double allocation before a double free. The test checks `PAGE_FAULTS`
  exactly and that `PAGE_CAPTURE` holds a fault of each of its parts, then fails with that reason,
  and any other failure fails it outright. Its earlier unexpected passes counted slots that took
  double frees in one cycle as faults in one cycle. The register file's unit test drives several
  faults in one cycle.
- `test_top_head_page_reuse` keeps every bank out of light sleep (`LIGHT_SLEEP_IDLE` at its largest
  value). With light sleep between its pairs, a write waits for its bank's wake, and frame B never
  took frame A's head page in 200 pairs, so the reuse of a head page released by a writer end is
  not reached at the top with light sleep on. The cause of the changed page order was not traced.
- Limits of the tests of the latest repairs: `test_top_cut_first_beat_burst[large]` passes on the RTL
  before the repair too, because no burst made a grant fall between the storing of a frame's first
  and second cells (the slow-writer case shows the repair). On the repaired egress a port is not
  granted its next frame while a held last beat owes its charge return, so
  `test_top_held_last_beat_returns` checks the accounts after the hold but no longer reaches a walk
  started behind the held beat. `test_top_apb_reset_write` cannot show a torn write, which no
  zero-delay simulation makes, and the small-build cases of `test_top_page_stall_free` passed
  before the repair. The leak of a refused copy granted last and the sweep's late pages are tested
  by deterministic shapes of the reported cases. The export checker (`dv/tb/exports.py`) runs in
  the export tests only. `test_top_export_latency` counts the waits that the ports do not show
  generously, so its phase under background traffic checks loosely, and it reaches no flush, cut
  copy or hold of the released frames at their mark.
- The queue proof assumes that a port's frame limit is constant while its writer is active, which
  rests on the pick holding that port's next cut-through first cell, and checks the bound export
  under that rule. The hold itself was found by reading and is not proved. The lone answer to a
  refused copy comes four cycles after its grant, past the proof's depth, so the proof checks that
  the refusal reaches the frame state marked cut, and the harness simulation checks the answer. That
  a refusal reaches the writer state before the frame's other copies finish was found by reasoning
  and is not proved.
- Test limits: a scrubber write-back meeting a newer write of its entry is not observable at the top.
  A flush taking effect in the same cycle as a grant cannot be forced (the cover point
  `c_flush_meets_grant` is reached by a start in the cycle of a grant). The counter storm runs on the
  small build's 6 ports, and some per-queue counters (`PEAK_DEPTH` of flowing queues, copies of
  frames with ingress errors) are checked as ranges. The released-frame bound is read from registers
  in `test_top_release_bound_single`, whose reads take 18 to 21 cycles, so a count up to about 57
  cycles after the last beat (48 in the small build) can pass there. The testbench's own check of
  the bound, from each charge return at admission to the count in `U`, is exact. The release burst test lets the twelve walkers finish in one cycle, but a flush removal
  cannot be pinned to that cycle from the ports, and a copy-pool drop cannot be made under settings
  that a commit accepts, so neither is shown to meet the finishes; no frames arrive during the
  burst. It holds the egress ports through a private reset hook of the stream sink of
  cocotbext-axi, whose pause still takes a beat. The cut-copy tests take a lone walker's finish as
  the later of its last beat and its last free, which the specification does not bound, and no
  top-level test drops a cut-through copy for lack of a copy entry.
