# Insch-MMU

Insch-MMU is the shared-buffer memory manager of a 12-port, 10 Gb/s time-sensitive Ethernet switch.
It stores frames in 64-byte pages of a shared SRAM buffer, links the pages of a frame through an
ECC-protected link memory, queues frames as copies on 96 egress queues, and hands them to a
time-aware scheduler that sits outside the block. Everything runs in one core clock (425 MHz target
on ASAP7) except the APB register slave.

```
             ingress AXI4-Stream x12                           egress AXI4-Stream x12
                    |                                                   ^
             +--------------+     +--------------+              +--------------+
             | ism_ingress  |     | ism_alloc    |<--frees------| ism_egress   |
             | beat->cell   |     | free lists,  |              | chain walker,|
             | cell FIFO    |     | caches, bump |              | cell->beat   |
             +------+-------+     +------+-------+              +---+----+-----+
                    |                    | pop                      |    ^
             +------v--------------------v-------+   reads          |    | grant
             | write pipeline: pick, admission   |------------+     |    |
             | slot, bank select, write, link    |            |     | +--+-----------+
             +------+-------------+--------------+            |     | | ism_queue    |<-- scheduler
                    | data        | chain                     |     | | queues, copy |    dequeue
             +------v------+ +----v---------+                 |     | | pool, frame  |--> head length,
             | ism_bank    | | ism_link     |<----------------+-----+ | state        |    bound flag
             | 16 banks    | | SECDED next  |<--------+               +------+-------+
             | arbiters    | | pointers     |         |                      | release
             +-------------+ +--------------+   +-----+--------+             |
                                                | ism_reclaim  |<------------+
                                                +--------------+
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
- Per-bank free lists threaded through the link memory, with prefetched free-page caches and bump
  pointers, so no initialization pass is needed after reset.
- Link memory with SECDED, inline correction and error counters (not yet readable, because the
  register file is not built).
- Bank arbiters that give the first cell of a granted frame and scheduled-class reads priority.
- Egress chain walkers that free pages behind a lone copy and release frames with the head page last.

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
| `make synth` | Synthesis of the large build at 425 MHz, slow corner (not in CI) |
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
| Cell rate each way, 65-byte frames on every port | 0.830 per cycle, no loss | 0.834 written, 0.831 read, no loss | `make test` (`test_top_line_rate_65`) |
| Data writes per stored cell | 1 | 1 | `make test` (`test_top_line_rate_64`) |
| Data reads per delivered copy of a cell | 1 | 1 | `make test` (`test_top_line_rate_64`) |
| Link accesses per delivered cell | at most 2 | 0.17 (64-byte), 1.03 (65-byte) | `make test` (`test_top_line_rate_64`, `test_top_line_rate_65`) |
| Scheduled first beat after a grant at an idle port | at most 20 cycles | 6 cycles worst over 144 grants, gates opening on every port at once | `make test` (`test_top_first_beat_latency`) |
| Worst setup slack at 425 MHz, ASAP7 slow corner | 0 ps or better | -1365 ps (the estimated layout misses the clock by 1235 ps) | `make synth` |
| Cells, registers, memory macros | | 446,297 cells, 90,095 registers, 304 macros | `make synth` |
| Area | | 1,082,153 um2 (the two-port memories are black boxes and not counted) | `make synth` |
| Page ownership models, six runs | no error, no deadlock | no error found in any run, 11.4 minutes in all | `make model` |
| Allocator page ownership proof, formal build | proved without bound | bounded proof of 9 cycles passes; it does not reach the free lists | `make formal` |

The power, admission and fairness targets are not measured, because the units behind them are not
built yet (see below).

## Known issues

- Timing is not met. After two rounds of RTL fixes (registered bank memory inputs, and a shorter
  enqueue decision in the queue unit) the worst setup slack from `make synth` is -1365 ps, and the
  best figure seen during the fixes was -1193 ps. The failing paths are in the queue unit: the
  dequeue grant from `i_deq_class` (which arrives at 30% of the cycle) into the grant registers, the
  cut-through record lookup into the enqueue decision, and the frame-state memory read address driven
  from that decision. Synthesis relaxes the whole clock around the worst path, so the other slacks are
  not meaningful until it is fixed. A registered frame-state read stage reached -840 ps in a trial,
  but it broke a top-level multicast test and was not kept. Synthesis also warns that some per-port
  arrays of 12 and 6 entries can be indexed past their end by a 4-bit or 3-bit port number.
- Admission is not built. Every copy is admitted, so red frames are forwarded
  (`test_top_red_frames`, expected to fail), and reservations, the shared pool, alpha thresholds,
  per-ingress limits and the enqueue backlog mark have no effect. The scheduled-loss and fairness
  targets are not measured.
- The register file is not built. Every APB access ends with `PSLVERR`, settings keep their reset
  values, and `o_irq` is always low (`test_top_register_reset_values`, expected to fail). There are no
  queue flushes, statistics counters, error capture or error injection registers.
- The power manager is not built. Every bank stays awake, so the idle-power target (at most 4 of 16
  banks awake at 20% load) and the wake-latency step test are not met or measured. Light sleep of
  idle data banks is built, but a bank with cached free pages is kept awake, so it rarely engages,
  and no top-level test measures it. Link memories never enter light sleep.
- The page-state memory, page-count audit, leak sweep and link scrubber are not built. Pages behind an
  uncorrectable link stay allocated until a sweep exists, and an uncorrectable free-list pop cuts that
  list with no rebuild scan, so its pages are lost until the next reset.
- A best-effort read on the write turn of its bank waits one cycle even when the write goes to another
  bank, so a bank serving only best-effort reads gives them at most one slot in two cycles. This keeps
  the write choice off the read-grant path. The 65-byte line-rate test passes with every bank awake,
  but the two-awake-bank case has not been run.
- Chain-write completion is tracked per ingress port, so a port with a finished store-and-forward frame
  is held back at the pick for a few cycles until its chain writes are done.
- No test measures the fairness of the reclaim read round robin (mutant row 21 is waived for that
  reason).
- The formal proof of the allocator is bounded at 9 cycles, too short to reach the free lists, so the
  two page invariants are proven only for the bump region, the caches and the free arbiter. The
  unbounded proof (k-induction and PDR) did not finish within five minutes and is open. No other unit
  has a proof yet.
