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
        | 16 banks,   | | SECDED next  |<--------+                   | state          |
        | arbiters    | | pointers     |         |                   +-------+--------+
        +------^------+ +------^-------+   +-----+--------+                  | release
               |  shutdown     |           | ism_reclaim  |<-----------------+
        +------+---------------+---+       +--------------+
        | ism_power: awake, drain, |
        | wake, shutdown per bank  |      APB --> ism_csr (registers, commit, interrupts) --> settings
        +--------------------------+                  ^ counters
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
  recomputed by an adder tree five cycles behind the decision.
- Per-bank free lists threaded through the link memory, with prefetched free-page caches and bump
  pointers, so no initialization pass is needed after reset.
- A bank power manager that drains the highest awake bank when the lower ones have room and wakes the
  next one on a free-page mark, write pressure or an empty allocation set. Idle awake banks also enter
  light sleep.
- Link memory with SECDED, inline correction and error counters.
- Bank arbiters that give the first cell of a granted frame and scheduled-class reads priority.
- Egress chain walkers that free pages behind a lone copy and release frames with the head page last.
- APB4 register file with shadow and active settings, a checked commit that waits while a smaller pool
  is still in use, interrupts, and 48-bit per-queue and per-bank counters kept by the statistics unit.
- A page audit unit (page-state memory, double allocation and free refusal, page-count audit, leak
  sweep and free-list rebuild) exists with its own unit test but is not yet wired into the top.

The documents are in `doc/`: the interface specification (ports, registers, ordering rules, errors
and budgets), the design review, the top-level test plan, and the notes on the ownership models and
the formal proofs. The C register header is in `sw/`.

## Using it

You need Verilator 5, slang, Python 3.11 with cocotb 2.1, cocotbext-axi, cocotbext-apb and pytest.
`.ci/run` installs the Python packages and runs the CI targets.

| Target | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the large and small builds |
| `make test` | Unit and top-level cocotb tests on fixed seeds (the test command) |
| `make elab` | Synthesis elaboration of both builds, refusing latches, loops, undriven and multiply driven nets |
| `make synth` | Synthesis of the large build at 425 MHz, slow corner, with the worst slack of every unit (not in CI) |
| `make model` | Murphi models of the page ownership protocol (not in CI) |
| `make formal` | SymbiYosys proofs on the formal build (not in CI) |
| `make mutants` | Planted-fault runs of the rows admitted to CI |

The tool-specific parts of the flow are described in `tools/README.rst`.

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
| Scheduled first beat after a grant at an idle port | at most 20 cycles | 6 cycles worst over 275 grants under overload, gates opening on every port at once | `make test` (`test_top_scheduled_under_overload`, `test_top_first_beat_latency`) |
| Best-effort share with N = 1, 2, 4, 8 congested queues, alpha 1 and 1/4 | within 2% of `alpha × S / (1 + N × alpha)` | worst 0.11% over the 8 cases | `make test` (`test_top_best_effort_share`) |
| Awake banks at 20% load, 256-byte frames | at most 4 of 16 on average | 2.00 of 16 | `make test` (`test_top_idle_power`) |
| Step from 20% to 100% load on every port | no frame lost to wake latency | no loss, 0 cycles with no bank able to give a page | `make test` (`test_top_idle_power`) |
| Link accesses per delivered cell | at most 2 | 1.91 at 20% load, 1.78 in the step | `make test` (`test_top_idle_power`) |
| 65-byte frames from two awake banks | 0.830 per cycle, no loss | passes, no loss | `make test` (`test_top_two_bank_line_rate_65`) |
| Worst setup slack at 425 MHz, ASAP7 slow corner | 0 ps or better in every unit | -544 ps (admission); per unit below | `make synth` |
| Cells, registers, memory macros | | 656,640 cells, 134,120 registers, 345 macros | `make synth` |
| Area | | 1,123,305 um2, memory macros included | `make synth` |
| Planted faults (mutant rows) in CI | every row killed, at most 2 waived | 43 of 43 run rows killed, rows 16 and 21 waived, row 35 proved equivalent; the register file's rows are not in CI yet | `make mutants` |
| Page ownership models, six runs | no error, no deadlock | no error found in any run, 11.4 minutes in all | `make model` |
| Allocator page ownership proof, formal build | proved without bound | bounded proof of 9 cycles passes; it does not reach the free lists | `make formal` |

Worst setup slack per unit at 425 MHz from `make synth` (large build, ideal clocks, estimated wires):

| Unit | Worst slack (ps) | Worst endpoint |
|---|---|---|
| `ism_admit` | -544 | charge returns of the walkers (`u_return`), then the per-port shared count (`u_charge`, -235) |
| `ism_bank` | -435 | light-sleep state of an arbiter |
| `ism_alloc` | -402 | per-bank free count |
| `ism_power` | -343 | shutdown decision |
| `ism_queue` | -330 | cut-through length fix entry, head counts (-158), copy placement (-172) |
| `ism_link` | -200 | bank arbiter round robin |
| `ism_egress` | -196 | walker link request |
| `ism_reclaim` | -67 | walk state |
| `ism_stats` | -41 | counter read-modify-write |
| `ism_write_pipe` | +369 | |
| `ism_csr` | +201 | |
| `ism_ingress` | +417 | |

## Known issues

- Timing is not met. After two rounds of restructuring in the queue unit (the dequeue port chosen a
  cycle ahead from registered requests, a staged enqueue decision, eight frame states per memory word
  with a registered read address) the worst slack of `make synth` went from -1365 ps to -239 ps, the
  best figure seen, with the main path alone. With admission, the register file, the power manager and
  the statistics unit in the top it is -544 ps, and nine units miss (table above). Synthesis still
  warns that 20 reads in the queue's cut-through record, grant and placement stages and in the
  admission charge stage can pass the end of a 12-entry per-port array with a 4-bit port number.
- `make test` takes far longer than the ten-minute aim of CI, because the acceptance tests of the
  requirements run on the large build for the cycle counts the specification sets (overload 20,000
  cycles, idle power 60,000 cycles and a load step, eight fairness cases, every register read on the
  large build). Each mutant now runs only against the one
  test its row names. The last `.ci/run` on a clean clone took 24 minutes: `make test` 19 minutes
  (the share, idle-power and line-rate tests of the large build are the longest), `make mutants` 4.4
  minutes, lint and elab under half a minute.
- The page audit unit (page-state memory, double allocation and double free refusal, page-count audit,
  leak sweep and free-list rebuild) is built and passes its own unit test, but it is not wired into
  the allocator or the top. Until it is, an uncorrectable free-list pop cuts that list and its pages
  stay lost until the next reset, pages left behind an uncorrectable link are never recovered and stay
  in the shared use, double allocation and double free are not refused, and the sweep, audit and
  rebuild registers read zero. In the unit's own test the rebuild's late-free path was never reached,
  and a sweep can be held off by an unbroken stream of frees until its timeout.
- The link scrubber and link error injection are not built. `LINK_INJECT` corrupts nothing, and
  `LINK_CAPTURE` does not show the access kind or the uncorrectable bit.
- Queue flush is not built. `FLUSH_CTRL` starts nothing, and admission has no input to stop charging a
  cut-through copy flushed while its writer is active.
- The queues do not report copy-pool drops, so `DROP_COPY_POOL` stays zero and such a copy never
  returns its charges. A copy ended by a broken chain before its length is known returns no cells, so
  its queue's count stays high until the next reset.
- The third invariant (best effort never holds a reserved page) can fail for a while when more than
  512 pages of discarded or released scheduled frames wait for reclaim while the shared pool is full,
  because the commit margin of the specification is 512 pages. The admission unit's model shows the
  case (four discarded 256-cell scheduled frames); no top-level test produces it.
- The shared use counts pages charged to no queue only from the hand-over to reclaim. Pages that a
  lone walker has read but not yet freed, and the head page between a copy's last beat and its release,
  are missing from it for a few cycles.
- Light sleep of an idle awake bank is held off while the bank holds cached free pages, so it rarely
  engages, and no top-level test measures it. Link memories never enter light sleep.
- Interrupt events and free-list cuts of several banks in one cycle are counted once.
  `STALL_CYCLES` also counts cycles in which a bank's cache is only briefly empty. The 48-bit counters
  wrap instead of saturating.
- With an APB clock much faster than the core clock, back-to-back register accesses can exceed the
  wait-state limit of the specification by a few APB cycles. The clock-domain crossings of the register
  bridge have no timing exceptions written yet.
- A best-effort read on the write turn of its bank waits one cycle even when the write goes to another
  bank. Chain-write completion is tracked per ingress port, so a port with a finished store-and-forward
  frame is held back at the pick for a few cycles until its chain writes are done.
- Mutant row 36 (a write to any register clears the per-port counters) survives every unit and
  top-level test, so the register file's four rows are not yet in CI. The test that reads the port
  counters after writes to other registers is still to be written.
- The formal proof of the allocator is bounded at 9 cycles, too short to reach the free lists. No other
  unit has a proof yet, and `make formal` is not in CI. There is no coverage target yet.
