# Allocator unit tests

import os
import random
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, Timer

LINK_READ_LATENCY = 2
CLOCK_NS = 10


def field(value, item, width):
    return (value >> (item * width)) & ((1 << width) - 1)


def pack(values, width):
    word = 0
    for item, value in enumerate(values):
        word |= (value & ((1 << width) - 1)) << (item * width)
    return word


class Bench:
    """Drives the allocator and its page audit as the write pipeline, the walkers and the link memory would."""

    def __init__(self, dut, ready_chance=0.7, max_cycles=100_000):
        self.dut = dut
        self.rng = random.Random(int(os.environ.get("ALLOC_SEED", "1")))
        self.banks = len(dut.o_alloc_available)
        self.sources = len(dut.i_free_valid)
        self.index_w = len(dut.o_alloc_index) // self.banks
        self.page_w = len(dut.i_free_page) // self.sources
        self.level_w = len(dut.o_alloc_level) // self.banks
        self.count_w = len(dut.o_bank_free_count) // self.banks
        self.pages_per_bank = 1 << self.index_w
        self.num_pages = self.banks * self.pages_per_bank
        self.ready_chance = ready_chance
        self.max_cycles = max_cycles

        # Link memory from random contents
        self.memory = [
            [self.rng.getrandbits(self.page_w) for _ in range(self.pages_per_bank)] for _ in range(self.banks)
        ]
        self.responses = [deque() for _ in range(self.banks)]
        self.uncorrectable_chance = 0.0

        # Page model
        self.live = set()
        self.live_per_bank = [0] * self.banks
        self.bump = [0] * self.banks
        self.awake = [1] * self.banks
        self.draining = [0] * self.banks
        self.restart = [0] * self.banks
        self.drain_start = [0] * self.banks
        self.power_pending = None
        self.cut_seen = 0
        self.refused_at = -10
        self.swept = set()
        self.slotted = {}
        self.slotted_per_bank = [0] * self.banks
        self.rebuild_pushes = 0
        self.refusals = 0

        # Requests held until taken
        self.free_pending = {}
        self.cycle = 0
        self.allocs = 0
        self.frees = 0
        self.stall_cycles = 0
        self.exhausted_stalls = 0
        self.list_accesses = 0
        self.null_writes = 0
        self.pushes = 0
        self.pops = 0

    def page(self, bank, index):
        return (bank << self.index_w) | index

    def bank_of(self, page):
        return page >> self.index_w

    def index_of(self, page):
        return page & (self.pages_per_bank - 1)

    async def reset(self):
        dut = self.dut
        dut.i_rst_n.value = 0
        dut.i_clk.value = 0
        await Timer(1, unit="ns")
        cocotb.start_soon(Clock(dut.i_clk, CLOCK_NS, unit="ns").start())
        dut.i_bank_awake.value = pack(self.awake, 1)
        dut.i_bank_draining.value = pack(self.draining, 1)
        dut.i_bank_drain_start.value = 0
        dut.i_bank_restart.value = 0
        dut.i_alloc_valid.value = 0
        dut.i_alloc_bank.value = 0
        dut.i_free_valid.value = 0
        dut.i_free_page.value = 0
        dut.i_list_ready.value = 0
        dut.i_list_rvalid.value = 0
        dut.i_list_rdata.value = 0
        dut.i_list_uncorrectable.value = 0
        dut.i_sweep_start.value = 0
        for _ in range(5):
            await FallingEdge(dut.i_clk)
        dut.i_rst_n.value = 1

    def set_power(self, awake, draining):
        """Change the power masks. A bank that leaves the allocation set is announced by a drain start in
        the next cycle, and the masks change in the cycle after, as the power manager does."""
        before = [self.awake[b] and not self.draining[b] for b in range(self.banks)]
        after = [awake[b] and not draining[b] for b in range(self.banks)]
        leaving = [int(before[b] and not after[b]) for b in range(self.banks)]
        if any(leaving):
            self.drain_start = leaving
            self.power_pending = (list(awake), list(draining))
        else:
            self.apply_power(awake, draining)

    def apply_power(self, awake, draining):
        for bank in range(self.banks):
            if self.awake[bank] and not awake[bank]:
                # A bank sleeps only with every page free, and wakes with a fresh bump region
                assert self.live_per_bank[bank] == 0, f"bank {bank} put to sleep with live pages"
                self.bump[bank] = 0
                self.restart[bank] = 1
                self.responses[bank].clear()
        self.awake = list(awake)
        self.draining = list(draining)

    def free(self, page, source=None):
        """Queue a free of a live page on a free source."""
        if source is None:
            idle = [s for s in range(self.sources) if s not in self.free_pending]
            if not idle:
                return False
            source = self.rng.choice(idle)
        assert page in self.live
        assert source not in self.free_pending
        assert page not in self.free_pending.values()
        self.free_pending[source] = page
        return True

    def freeable(self):
        """Live pages not already queued for a free."""
        queued = set(self.free_pending.values())
        return [p for p in self.live if p not in queued]

    async def step(self, alloc_policy="fullest"):
        dut = self.dut
        await FallingEdge(dut.i_clk)
        self.cycle += 1
        assert self.cycle < self.max_cycles, f"watchdog: {self.cycle} cycles"
        # Change the masks in the cycle after their drain start
        if self.power_pending is not None and not any(self.drain_start):
            self.apply_power(*self.power_pending)
            self.power_pending = None
        dut.i_bank_awake.value = pack(self.awake, 1)
        dut.i_bank_draining.value = pack(self.draining, 1)
        dut.i_bank_drain_start.value = pack(self.drain_start, 1)
        self.drain_start = [0] * self.banks
        # Pulse the restart with the shutdown, as the power manager does
        dut.i_bank_restart.value = pack(self.restart, 1)
        self.restart = [0] * self.banks
        await Timer(1, unit="ns")

        # Registered outputs
        available = dut.o_alloc_available.value.to_unsigned()
        levels = dut.o_alloc_level.value.to_unsigned()
        indices = dut.o_alloc_index.value.to_unsigned()
        free_count = dut.o_free_count.value.to_unsigned()
        bank_counts = dut.o_bank_free_count.value.to_unsigned()

        # Free counts add up, except while a bank is rebuilt or a refused free is in flight
        rebuilding = dut.o_rebuilding.value.to_unsigned()
        refused_slotted = not all(self.slotted.values())
        if rebuilding == 0 and not refused_slotted and self.cycle - self.refused_at > 5:
            assert free_count + len(self.live) == self.num_pages, (
                f"cycle {self.cycle}: free count {free_count} + live {len(self.live)} != {self.num_pages}"
            )
            for bank in range(self.banks):
                count = field(bank_counts, bank, self.count_w)
                slotted = self.slotted_per_bank[bank]
                assert count + self.live_per_bank[bank] + slotted == self.pages_per_bank, (
                    f"cycle {self.cycle}: bank {bank} counts {count} free with {self.live_per_bank[bank]} live "
                    f"and {slotted} in free slots"
                )
        elif rebuilding:
            assert free_count + len(self.live) <= self.num_pages

        # The allocation set is exhausted exactly when none of its banks counts a free page, a bank under
        # rebuild left out
        exhausted = int(dut.o_alloc_exhausted.value)
        holding = [
            b for b in range(self.banks)
            if self.awake[b] and not self.draining[b] and not (rebuilding >> b) & 1 and field(bank_counts, b, self.count_w)
        ]
        assert exhausted == int(not holding), (
            f"cycle {self.cycle}: exhausted flag {exhausted} with banks {holding} holding free pages"
        )
        if exhausted:
            assert available == 0, f"cycle {self.cycle}: exhausted allocation set offers banks {available:#x}"

        # Availability follows the power masks
        for bank in range(self.banks):
            if (available >> bank) & 1:
                assert self.awake[bank] and not self.draining[bank], f"bank {bank} offered while asleep or draining"
                assert field(levels, bank, self.level_w) > 0

        # Pick a bank like the write pipeline
        choice = None
        candidates = [b for b in range(self.banks) if (available >> b) & 1]
        if alloc_policy and candidates:
            if alloc_policy == "fullest":
                choice = max(candidates, key=lambda b: (field(levels, b, self.level_w), -b))
            elif alloc_policy == "random":
                choice = self.rng.choice(candidates)
            elif callable(alloc_policy):
                choice = alloc_policy(candidates)
        elif alloc_policy:
            self.stall_cycles += 1
            self.exhausted_stalls += exhausted
        dut.i_alloc_valid.value = int(choice is not None)
        dut.i_alloc_bank.value = choice or 0

        # Free requests
        sources = sorted(self.free_pending)
        dut.i_free_valid.value = pack([int(s in self.free_pending) for s in range(self.sources)], 1)
        dut.i_free_page.value = pack([self.free_pending.get(s, 0) for s in range(self.sources)], self.page_w)

        # Link memory: random readiness and responses due this cycle
        ready = [int(self.awake[b] and self.rng.random() < self.ready_chance) for b in range(self.banks)]
        rvalid = [0] * self.banks
        rdata = [0] * self.banks
        uncorrectable = [0] * self.banks
        for bank in range(self.banks):
            queue = self.responses[bank]
            if queue and queue[0][0] == self.cycle:
                _, rvalid[bank], rdata[bank], uncorrectable[bank] = queue.popleft()
                assert self.awake[bank]
        dut.i_list_ready.value = pack(ready, 1)
        dut.i_list_rvalid.value = pack(rvalid, 1)
        dut.i_list_rdata.value = pack(rdata, self.page_w)
        dut.i_list_uncorrectable.value = pack(uncorrectable, 1)
        self.cut_seen += sum(uncorrectable)

        await Timer(1, unit="ns")

        # Allocation taken at the next edge
        if choice is not None:
            page = self.page(choice, field(indices, choice, self.index_w))
            assert page not in self.live, f"cycle {self.cycle}: page {page:#x} handed out twice"
            assert self.index_of(page) < self.bump[choice], (
                f"cycle {self.cycle}: page {page:#x} handed out before its null write"
            )
            self.live.add(page)
            self.live_per_bank[choice] += 1
            self.allocs += 1

        # Audit verdicts and sweep frees of this edge
        if int(dut.o_rebuild_free_push.value):
            self.rebuild_pushes += 1
        if int(dut.o_free_refused.value):
            self.refusals += 1
        if int(dut.o_sweep_free_taken.value):
            page = int(dut.o_sweep_free_page.value)
            assert page in self.live, f"cycle {self.cycle}: sweep frees page {page:#x}, which is not allocated"
            assert page not in self.free_pending.values(), f"cycle {self.cycle}: sweep frees page {page:#x} twice"
            self.live.remove(page)
            self.live_per_bank[self.bank_of(page)] -= 1
            self.slotted[page] = True
            self.slotted_per_bank[self.bank_of(page)] += 1
            self.swept.add(page)

        # Free handshakes: a ready means the source's input slot has room, and every source can hand over a
        # free in the same cycle. The allocator grants one a cycle from the slots to the bank and the audit.
        ready_mask = dut.o_free_ready.value.to_unsigned()
        taken = [s for s in sources if (ready_mask >> s) & 1]
        self.offered = list(sources)
        self.ready_mask = ready_mask
        if int(dut.o_free_check_valid.value):
            page = int(dut.o_free_check_page.value)
            assert page in self.slotted, f"cycle {self.cycle}: free of page {page:#x} granted without a slot"
            if self.slotted.pop(page):
                self.slotted_per_bank[self.bank_of(page)] -= 1
            else:
                self.refused_at = self.cycle
        for source in taken:
            page = self.free_pending.pop(source)
            live = page in self.live
            if live:
                self.live.remove(page)
                self.live_per_bank[self.bank_of(page)] -= 1
                self.slotted_per_bank[self.bank_of(page)] += 1
            assert page not in self.slotted, f"cycle {self.cycle}: page {page:#x} in two free slots"
            self.slotted[page] = live
            self.frees += 1

        # Link accesses
        valid = dut.o_list_valid.value.to_unsigned()
        write = dut.o_list_write.value.to_unsigned()
        null = dut.o_list_null.value.to_unsigned()
        index = dut.o_list_index.value.to_unsigned()
        wdata = dut.o_list_wdata.value.to_unsigned()
        for bank in range(self.banks):
            if not (valid >> bank) & 1:
                continue
            assert self.awake[bank], f"cycle {self.cycle}: link access to sleeping bank {bank}"
            if not ready[bank]:
                continue
            self.list_accesses += 1
            entry = field(index, bank, self.index_w)
            page = self.page(bank, entry)
            data = field(wdata, bank, self.page_w)
            if (write >> bank) & 1:
                if (null >> bank) & 1:
                    # A page leaves the bump region
                    assert entry == self.bump[bank], (
                        f"cycle {self.cycle}: null write to {entry} with bump at {self.bump[bank]}"
                    )
                    assert data == 0
                    self.bump[bank] += 1
                    self.null_writes += 1
                else:
                    assert page not in self.live, f"cycle {self.cycle}: live page {page:#x} pushed"
                    assert entry < self.bump[bank], f"cycle {self.cycle}: bump page {page:#x} pushed"
                    assert data == 0 or self.bank_of(data) == bank, f"cycle {self.cycle}: push links out of bank"
                    self.pushes += 1
                self.memory[bank][entry] = data
            else:
                assert not (null >> bank) & 1
                assert page not in self.live, f"cycle {self.cycle}: pop of live page {page:#x}"
                assert entry < self.bump[bank], f"cycle {self.cycle}: pop of bump page {page:#x}"
                bad = int(self.rng.random() < self.uncorrectable_chance)
                self.responses[bank].append((self.cycle + LINK_READ_LATENCY, 1, self.memory[bank][entry], bad))
                self.pops += 1

    async def settle(self, cycles):
        for _ in range(cycles):
            await self.step(alloc_policy=None)

    async def free_all(self, limit):
        """Free every live page and wait until all are taken and granted out of the free slots."""
        start = self.cycle
        while (self.live or self.slotted) and self.cycle - start < limit:
            while len(self.free_pending) < self.sources and self.freeable():
                self.free(self.rng.choice(self.freeable()))
            await self.step(alloc_policy=None)
        assert not self.live and not self.free_pending and not self.slotted, "frees not all taken"

    async def drain(self, limit):
        """Allocate until no page is left, then check that every page came back."""
        start = self.cycle
        idle = 0
        while idle < 64:
            before = self.allocs
            await self.step(alloc_policy="fullest")
            idle = idle + 1 if self.allocs == before else 0
            assert self.cycle - start < limit, "watchdog: drain"
        assert int(self.dut.o_alloc_exhausted.value), "allocation set drained but not reported exhausted"
        return self.dut.o_free_count.value.to_unsigned()

    def report(self, label):
        self.dut._log.info(
            f"{label}: {self.cycle} cycles, {self.allocs} allocs, {self.frees} frees, "
            f"{self.null_writes} null writes, {self.pushes} pushes, {self.pops} pops, "
            f"{self.stall_cycles} alloc stall cycles ({self.exhausted_stalls} with no free page), {len(self.live)} live"
        )


def awake_pages(bench):
    return sum(bench.pages_per_bank for b in range(bench.banks) if bench.awake[b])


@cocotb.test()
async def random_traffic(dut):
    """Random allocations and frees with random link readiness, then every page comes back."""
    awake_banks = int(os.environ.get("ALLOC_AWAKE", "0"))
    cycles = int(os.environ.get("ALLOC_CYCLES", "3000"))
    bench = Bench(dut, ready_chance=0.6)
    if awake_banks:
        bench.awake = [int(b < awake_banks) for b in range(bench.banks)]
    await bench.reset()
    total = awake_pages(bench)

    # Swing the live set between nearly empty and nearly full so lists fill and drain
    target_high = True
    while bench.cycle < cycles:
        if target_high and len(bench.live) > total * 0.85:
            target_high = False
        elif not target_high and len(bench.live) < total * 0.1:
            target_high = True
        alloc_chance = 0.95 if target_high else 0.3
        free_chance = 0.1 if target_high else 0.9
        for _ in range(2):
            if bench.rng.random() < free_chance and len(bench.free_pending) < 4 and bench.freeable():
                bench.free(bench.rng.choice(bench.freeable()))
        policy = bench.rng.choice(["fullest", "random"]) if bench.rng.random() < alloc_chance else None
        await bench.step(alloc_policy=policy)
        if bench.cycle % 1000 == 0:
            bench.report("progress")

    await bench.free_all(limit=total * 4 + 1000)
    await bench.settle(20)
    left = await bench.drain(limit=total * 3 + 1000)
    bench.report("drained")
    assert left == bench.num_pages - total, f"{left} pages still counted free after the drain"
    assert len(bench.live) == total, f"only {len(bench.live)} of {total} pages came back"


@cocotb.test()
async def steady_stream(dut):
    """One allocation and one free every cycle are sustained."""
    cycles = int(os.environ.get("ALLOC_CYCLES", "3000"))
    bench = Bench(dut, ready_chance=0.8)
    await bench.reset()
    await bench.settle(10)

    # Build up a pool of live pages to free from
    pool = min(bench.num_pages // 2, 256)
    while len(bench.live) < pool:
        await bench.step(alloc_policy="fullest")

    start_cycle, start_allocs, start_frees = bench.cycle, bench.allocs, bench.frees
    while bench.cycle - start_cycle < cycles:
        while len(bench.free_pending) < 3:
            bench.free(bench.rng.choice(bench.freeable()))
        await bench.step(alloc_policy="fullest")
    span = bench.cycle - start_cycle
    alloc_rate = (bench.allocs - start_allocs) / span
    free_rate = (bench.frees - start_frees) / span
    bench.report("steady")
    dut._log.info(f"steady: {alloc_rate:.3f} allocs and {free_rate:.3f} frees per cycle")
    assert alloc_rate >= 0.99, f"allocation rate {alloc_rate:.3f}"
    assert free_rate >= 0.99, f"free rate {free_rate:.3f}"


@cocotb.test()
async def full_slots(dut):
    """Every source offers a free in every cycle while the free slots are full, and each page comes back once."""
    cycles = int(os.environ.get("ALLOC_CYCLES", "600"))
    bench = Bench(dut, ready_chance=0.25)
    await bench.reset()
    await bench.settle(10)

    def prefer(candidates):
        return 0 if 0 in candidates else None

    # Allocate a pool from bank 0, whose frees then wait for its push FIFO and list
    pool = min(bench.pages_per_bank - 16, 512)
    while len(bench.live) < pool:
        await bench.step(alloc_policy=prefer)
    bench.report("allocated")

    # Offer on every source in every cycle, and count the cycles in which every source offers and no slot
    # has room
    blocked = 0
    most_slotted = 0
    start = bench.cycle
    while bench.cycle - start < cycles and bench.freeable():
        for source in range(bench.sources):
            if source not in bench.free_pending and bench.freeable():
                bench.free(bench.rng.choice(bench.freeable()), source=source)
        await bench.step(alloc_policy=None)
        if len(bench.offered) == bench.sources and bench.ready_mask == 0:
            blocked += 1
        most_slotted = max(most_slotted, len(bench.slotted))
    dut._log.info(f"full slots: {blocked} cycles with every source offering and every slot full, "
                  f"at most {most_slotted} frees in the slots")
    assert blocked >= 100, f"only {blocked} cycles with every slot full and every source offering"
    assert most_slotted == 2 * bench.sources, f"at most {most_slotted} frees held in the slots"

    # Every page comes back once, and the counts return to the page total
    await bench.free_all(limit=bench.num_pages * 4)
    await bench.settle(20)
    bench.report("freed")
    free_count = dut.o_free_count.value.to_unsigned()
    assert free_count == bench.num_pages, f"free count {free_count} after every page came back"
    counts = dut.o_bank_free_count.value.to_unsigned()
    for bank in range(bench.banks):
        count = field(counts, bank, bench.count_w)
        assert count == bench.pages_per_bank, f"bank {bank} counts {count} free pages after every page came back"
    left = await bench.drain(limit=bench.num_pages * 3 + 1000)
    assert left == 0 and len(bench.live) == bench.num_pages, f"{len(bench.live)} pages allocated again, {left} left"


@cocotb.test()
async def drain_start_pop(dut):
    """A pop in the cycle of a drain start is taken and counted, and the bank is offered no more after it."""
    bench = Bench(dut, ready_chance=0.7)
    await bench.reset()
    await bench.settle(40)

    def prefer(candidates):
        return 1 if 1 in candidates else candidates[0]

    # Drain bank 1 while its cache holds pages, and pop from it in the cycle of the drain start
    assert (dut.o_alloc_available.value.to_unsigned() >> 1) & 1, "bank 1 offers no page before the drain"
    bench.set_power(bench.awake, [int(b == 1) for b in range(bench.banks)])
    before = {p for p in bench.live if bench.bank_of(p) == 1}
    await bench.step(alloc_policy=prefer)
    taken = {p for p in bench.live if bench.bank_of(p) == 1} - before
    dut._log.info(f"pages of bank 1 taken in the cycle of its drain start: {sorted(taken)}")
    assert len(taken) == 1, "no page taken from bank 1 in the cycle of its drain start"
    for _ in range(60):
        await bench.step(alloc_policy=prefer)
        assert (dut.o_alloc_available.value.to_unsigned() >> 1) & 1 == 0, "draining bank 1 offered"
        assert {p for p in bench.live if bench.bank_of(p) == 1} <= taken, "page allocated from draining bank 1"
    count = field(dut.o_bank_free_count.value.to_unsigned(), 1, bench.count_w)
    assert count == bench.pages_per_bank - 1, f"bank 1 counts {count} free pages with one taken at its drain start"
    await bench.free_all(limit=bench.num_pages * 4)
    await bench.settle(8)
    count = field(dut.o_bank_free_count.value.to_unsigned(), 1, bench.count_w)
    assert count == bench.pages_per_bank, f"drained bank counts {count} free pages"

@cocotb.test()
async def power_masks(dut):
    """Sleeping and draining banks give no pages, and a woken bank starts a fresh bump region."""
    bench = Bench(dut, ready_chance=0.7)
    bench.awake = [int(b < 2) for b in range(bench.banks)]
    await bench.reset()

    async def run(cycles, banks):
        for _ in range(cycles):
            if bench.rng.random() < 0.6 and len(bench.free_pending) < 3 and bench.freeable():
                bench.free(bench.rng.choice(bench.freeable()))
            await bench.step(alloc_policy="random" if bench.rng.random() < 0.6 else None)
            assert all(bench.bank_of(p) in banks for p in bench.live)

    await run(300, {0, 1})

    # Drain bank 1: no new pages from it once the drain has started, its frees still come back. A page
    # may still be taken from it in the cycle of the drain start.
    bench.set_power(bench.awake, [int(b == 1) for b in range(bench.banks)])
    await run(4, {0, 1})
    live_before = {p for p in bench.live if bench.bank_of(p) == 1}
    for _ in range(400):
        if not any(bench.bank_of(p) == 1 for p in bench.live):
            break
        mine = [p for p in bench.freeable() if bench.bank_of(p) == 1]
        if mine and len(bench.free_pending) < 3:
            bench.free(mine[0])
        await bench.step(alloc_policy="fullest")
        new = {p for p in bench.live if bench.bank_of(p) == 1} - live_before
        assert not new, "page allocated from a draining bank"
    assert not any(bench.bank_of(p) == 1 for p in bench.live)
    await bench.settle(4)
    count = field(dut.o_bank_free_count.value.to_unsigned(), 1, bench.count_w)
    assert count == bench.pages_per_bank, f"drained bank counts {count} free pages"

    # Sleep bank 1, wake bank 2 and later bank 1 again
    bench.set_power([int(b in (0, 2)) for b in range(bench.banks)], [0] * bench.banks)
    await run(300, {0, 2})
    bench.set_power([int(b in (0, 1, 2)) for b in range(bench.banks)], [0] * bench.banks)
    await run(300, {0, 1, 2})
    bench.report("power")
    assert bench.null_writes > 0


@cocotb.test()
async def uncorrectable_pop(dut):
    """An uncorrectable pop cuts its list, still hands out the popped page, and the rest keeps working."""
    bench = Bench(dut, ready_chance=0.9)
    bench.awake = [int(b < 1) for b in range(bench.banks)]
    await bench.reset()
    total = awake_pages(bench)

    # Take every page of the bank, then return them so most sit on the lists
    left = await bench.drain(limit=total * 3 + 1000)
    assert len(bench.live) == total
    await bench.free_all(limit=total * 4 + 1000)
    await bench.settle(20)
    assert bench.pushes > 0

    # Allocate again with corrupted pops
    bench.uncorrectable_chance = 0.02
    free_before = dut.o_free_count.value.to_unsigned()
    rebuilds = 0
    while bench.cut_seen == 0:
        await bench.step(alloc_policy="fullest")
        assert bench.cycle < total * 20
    bench.uncorrectable_chance = 0.0
    await bench.step(alloc_policy="fullest")
    while dut.o_rebuilding.value.to_unsigned():
        rebuilds += 1
        await bench.step(alloc_policy="fullest")
        assert rebuilds < total * 8, "watchdog: rebuild did not end"
    await bench.drain(limit=total * 3 + 1000)
    await bench.settle(8)
    left = dut.o_free_count.value.to_unsigned()
    lost = total - len(bench.live)
    bench.report("cut")
    dut._log.info(f"{bench.cut_seen} cut(s), rebuilt in {rebuilds} cycles, {lost} pages lost, {free_before} free before")
    assert rebuilds > 0, "no rebuild followed the cut"
    assert lost == 0, f"{lost} pages lost to the cut"
    assert left == bench.num_pages - total, f"free count {left} after the drain"


@cocotb.test()
async def list_refill_rate(dut):
    """With the bump region used up, list pops refill one bank at one page every two cycles or better."""
    bench = Bench(dut, ready_chance=1.0)
    bench.awake = [int(b < 1) for b in range(bench.banks)]
    await bench.reset()
    total = awake_pages(bench)
    await bench.drain(limit=total * 3 + 1000)
    await bench.free_all(limit=total * 4 + 1000)
    await bench.settle(20)
    assert bench.pushes > 0

    # Allocate from the lists alone
    cycles = min(600, total // 2)
    start_cycle, start_allocs, start_pops = bench.cycle, bench.allocs, bench.pops
    while bench.cycle - start_cycle < cycles:
        await bench.step(alloc_policy="fullest")
    rate = (bench.allocs - start_allocs) / cycles
    bench.report("list refill")
    dut._log.info(f"list refill: {rate:.3f} pages per cycle, {bench.pops - start_pops} pops")
    assert bench.pops > start_pops
    assert rate >= 0.5, f"list refill gave {rate:.3f} pages per cycle"


@cocotb.test()
async def push_during_pop(dut):
    """CE-4: with the cache full, frees are pushed while list pops are in flight, and every page comes back once."""
    bench = Bench(dut, ready_chance=0.3)
    bench.awake = [int(b < 1) for b in range(bench.banks)]
    await bench.reset()
    total = awake_pages(bench)
    bank = 0
    unit = dut.u_alloc.g_bank[bank].u_bank

    # Use up the bump region and return every page, so the cache is full and the lists hold the rest
    await bench.drain(limit=total * 3 + 1000)
    await bench.free_all(limit=total * 4 + 1000)
    await bench.settle(20)
    level = field(dut.o_alloc_level.value.to_unsigned(), bank, bench.level_w)
    dut._log.info(f"cycle {bench.cycle}: cache holds {level} pages, {bench.pushes} pushes so far")
    assert bench.pushes > 0 and level == 8, f"cache holds {level} pages after every page was freed"

    # Take half of the bank, so there are pages to free
    while len(bench.live) < total // 2:
        await bench.step(alloc_policy="fullest")

    # Alternate bursts of frees, which fill the cache and then the push FIFO, with bursts of allocations, which
    # pop the lists while the FIFO still holds frees
    pops_at = []
    near_pop = 0
    both_wait = 0
    start = bench.cycle
    cycles = int(os.environ.get("ALLOC_CYCLES", "3000"))
    alloc_chance = float(os.environ.get("ALLOC_CHANCE", "0.8"))
    burst_end = start
    freeing = False
    while bench.cycle - start < cycles:
        if bench.cycle >= burst_end:
            # Keep about half of the bank live, so both bursts find pages
            freeing = not freeing and len(bench.live) > total // 4
            burst_end = bench.cycle + (bench.rng.randint(6, 12) if freeing else bench.rng.randint(12, 24))
        # Allocate in most cycles of a burst, so the cache falls below its refill mark faster than refill
        # pages pass their audit check, and both lists get a pop in flight
        policy = None if freeing or bench.rng.random() >= alloc_chance else "fullest"
        frees = 2 if freeing else 0
        for _ in range(frees):
            if len(bench.free_pending) < bench.sources and bench.freeable():
                bench.free(bench.rng.choice(bench.freeable()))
        pops, pushes = bench.pops, bench.pushes
        await bench.step(alloc_policy=policy)

        # Count pushes with a pop of the bank taken in the two cycles before, whose response is still due
        if bench.pushes > pushes and any(bench.cycle - cycle <= 2 for cycle in pops_at):
            near_pop += 1
        if bench.pops > pops:
            pops_at = pops_at[-3:] + [bench.cycle]
        if int(unit.list_pending_r.value) == 3 and int(unit.push_count_r.value):
            both_wait += 1

        if (bench.cycle - start) % 1000 == 0:
            bench.report("progress")
            dut._log.info(f"{near_pop} pushes within two cycles of a pop, {both_wait} cycles with frees waiting "
                          "while both lists had a pop in flight")

    # Free everything, then check that each freed page is handed out again exactly once
    await bench.free_all(limit=total * 4 + 1000)
    await bench.settle(20)
    left = await bench.drain(limit=total * 3 + 1000)
    bench.report("push during pop")
    dut._log.info(f"{near_pop} pushes within two cycles of a pop, {both_wait} cycles with frees waiting while both "
                  "lists had a pop in flight")
    assert left == bench.num_pages - total, f"free count {left} after the drain"
    assert len(bench.live) == total, f"only {len(bench.live)} of {total} pages came back"
    assert near_pop > 0, "no push came while a pop was in flight"
    assert both_wait > 0, "no free waited while both lists had a pop in flight"


@cocotb.test()
async def double_free(dut):
    """A free of a free page is refused, counted once, and the page is never handed out twice."""
    bench = Bench(dut, ready_chance=0.8)
    await bench.reset()
    await bench.settle(10)
    while len(bench.live) < 64:
        await bench.step(alloc_policy="fullest")
    victims = bench.rng.sample(sorted(bench.live), 3)
    for page in victims:
        bench.free(page)
    while bench.free_pending:
        await bench.step(alloc_policy=None)
    await bench.settle(8)

    # Free each page again, one at a time
    for page in victims:
        bench.free_pending[bench.rng.randrange(bench.sources)] = page
        while bench.free_pending:
            await bench.step(alloc_policy=None)
        await bench.settle(8)
    faults = dut.o_fault_counts.value.to_unsigned()
    bench.report("double free")
    dut._log.info(f"{bench.refusals} refused frees, fault counts {faults:#010x}")
    assert bench.refusals == len(victims), f"{bench.refusals} refusals for {len(victims)} double frees"
    assert faults >> 16 == len(victims) and faults & 0xFFFF == 0, f"fault counts {faults:#010x}"
    assert not int(dut.o_audit_mismatch.value), "page-count audit flagged a refused free"

    # Every page comes back exactly once
    await bench.free_all(limit=bench.num_pages * 4)
    await bench.settle(20)
    left = await bench.drain(limit=bench.num_pages * 3 + 1000)
    assert left == 0 and len(bench.live) == bench.num_pages, f"{len(bench.live)} pages after the drain"


@cocotb.test()
async def rebuild_free_push(dut):
    """Frees into a bank under rebuild are pushed once the scan has passed them, and no page is lost or doubled."""
    bench = Bench(dut, ready_chance=0.9)
    bench.awake = [int(b < 1) for b in range(bench.banks)]
    await bench.reset()
    total = awake_pages(bench)
    await bench.drain(limit=total * 3 + 1000)
    await bench.free_all(limit=total * 4 + 1000)
    await bench.settle(20)

    rounds = 0
    while bench.rebuild_pushes == 0 and rounds < 8:
        rounds += 1
        # Hold half of the bank, then pop with a corrupted pointer
        while len(bench.live) < total // 2:
            await bench.step(alloc_policy="fullest")
        bench.uncorrectable_chance = 0.2
        cuts = bench.cut_seen
        while bench.cut_seen == cuts:
            await bench.step(alloc_policy="fullest")
            assert bench.cycle < total * 40
        bench.uncorrectable_chance = 0.0

        # Free live pages of the bank, low indices first, once the scan is well under way
        order = sorted(bench.freeable(), key=bench.index_of)
        cycles = 0
        while dut.o_rebuilding.value.to_unsigned() or cycles < 4:
            while cycles > 100 and order and len(bench.free_pending) < 2:
                page = order.pop(0)
                if page in bench.live:
                    bench.free(page)
            await bench.step(alloc_policy=None)
            cycles += 1
            assert cycles < total * 8, "watchdog: rebuild did not end"
        bench.report(f"rebuild round {rounds}")
        dut._log.info(f"round {rounds}: {bench.rebuild_pushes} frees pushed during rebuilds")

    assert bench.rebuild_pushes > 0, "no free was pushed during a rebuild"
    await bench.free_all(limit=total * 4 + 1000)
    await bench.settle(20)
    left = await bench.drain(limit=total * 3 + 1000)
    bench.report("rebuild push")
    assert left == bench.num_pages - total, f"free count {left} after the drain"
    assert len(bench.live) == total, f"only {len(bench.live)} of {total} pages came back"


async def run_sweep(bench, limit):
    dut = bench.dut
    dut.i_sweep_start.value = 1
    await bench.step(alloc_policy=None)
    dut.i_sweep_start.value = 0
    start = bench.cycle
    while True:
        await bench.step(alloc_policy=None)
        if not int(dut.o_sweep_busy.value):
            break
        assert bench.cycle - start < limit, "watchdog: sweep did not end"
    return int(dut.o_sweep_done.value), int(dut.o_sweep_freed.value)


@cocotb.test()
async def sweep_smoke(dut):
    """A sweep with nothing leaked frees nothing, one after leaks frees exactly the leaked pages."""
    bench = Bench(dut, ready_chance=0.8)
    await bench.reset()
    await bench.settle(10)

    # Traffic, then every page back: no page stays marked allocated
    for _ in range(600):
        if bench.rng.random() < 0.5 and len(bench.free_pending) < 3 and bench.freeable():
            bench.free(bench.rng.choice(bench.freeable()))
        await bench.step(alloc_policy="fullest" if bench.rng.random() < 0.6 else None)
    await bench.free_all(limit=bench.num_pages * 4)
    await bench.settle(10)
    allocated = dut.o_audit_allocated.value.to_unsigned()
    assert allocated == 0, f"{allocated} pages still marked allocated after traffic"
    done, freed = await run_sweep(bench, limit=bench.num_pages * 4)
    dut._log.info(f"sweep with nothing leaked: done {done}, {freed} pages freed")
    assert done and freed == 0, f"sweep freed {freed} pages with nothing leaked"

    # Leak pages: the unit has no frames, so every page marked allocated is a leak
    while len(bench.live) < 40:
        await bench.step(alloc_policy="random")
    leaked = set(bench.live)
    done, freed = await run_sweep(bench, limit=bench.num_pages * 4)
    await bench.settle(10)
    dut._log.info(f"sweep after {len(leaked)} leaks: done {done}, {freed} pages freed")
    assert done and freed == len(leaked) and bench.swept == leaked, f"sweep freed {freed} of {len(leaked)} leaks"
    allocated = dut.o_audit_allocated.value.to_unsigned()
    assert allocated == 0, f"{allocated} pages marked allocated after the sweep"
    assert dut.o_free_count.value.to_unsigned() == bench.num_pages
    assert not int(dut.o_audit_mismatch.value), "page-count audit flagged a sweep"
