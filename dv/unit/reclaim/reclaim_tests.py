# Reclaim unit tests

import os
import random
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, Timer

LINK_READ_LATENCY = 2
CLOCK_NS = 10


def read(signal):
    value = signal.value
    return value.to_unsigned() if hasattr(value, "to_unsigned") else int(value)


class Chain:
    def __init__(self, pages, head_only, discard):
        self.pages = pages
        self.head_only = head_only
        self.discard = discard
        self.bad_read = None
        self.freed = []

    @property
    def head(self):
        return self.pages[0]

    def expected(self):
        """Pages this chain must give back."""
        if self.head_only or len(self.pages) == 1:
            return [self.head]
        if self.bad_read is not None:
            # Pages after the head up to the one whose entry read failed, then the head
            return self.pages[1 : self.bad_read + 1] + [self.head]
        return self.pages[1:] + [self.head]


class Bench:
    """Feeds chains to reclaim and plays the link memory and the free port."""

    def __init__(self, dut, link_ready=1.0, free_ready=1.0, max_cycles=200_000):
        self.dut = dut
        self.rng = random.Random(int(os.environ.get("RECLAIM_SEED", "1")))
        self.page_w = len(dut.o_link_page)
        self.count_w = len(dut.i_release) - self.page_w - 1
        self.num_pages = 1 << self.page_w
        self.link_ready = link_ready
        self.free_ready = free_ready
        self.max_cycles = max_cycles
        self.memory = [self.rng.getrandbits(self.page_w) for _ in range(self.num_pages)]
        self.owner = {}
        self.used = set()
        self.inputs = {False: deque(), True: deque()}
        self.responses = deque()
        self.chains = []
        self.cycle = 0
        self.freed = 0
        self.reads = 0
        self.uncorrectable_pulses = 0
        self.bad_reads = set()

    def pack(self, chain):
        cells = 1 if chain.head_only else len(chain.pages)
        return (chain.head << (self.count_w + 1)) | (cells << 1) | int(chain.head_only)

    def add_chain(self, length, head_only=False, discard=False, bad_read=None):
        """Thread a chain of fresh pages through the link memory and queue it."""
        free = [p for p in range(self.num_pages) if p not in self.used] if len(self.used) > self.num_pages // 2 else None
        pages = []
        while len(pages) < length:
            page = self.rng.choice(free) if free else self.rng.randrange(self.num_pages)
            if page not in self.used:
                self.used.add(page)
                pages.append(page)
                if free:
                    free.remove(page)
        for current, following in zip(pages, pages[1:]):
            self.memory[current] = following
        chain = Chain(pages, head_only, discard)
        if bad_read is not None:
            chain.bad_read = bad_read
            self.bad_reads.add(pages[bad_read])
        for page in pages:
            self.owner[page] = chain
        self.chains.append(chain)
        self.inputs[discard].append(chain)
        return chain

    async def reset(self):
        dut = self.dut
        dut.i_rst_n.value = 0
        dut.i_clk.value = 0
        await Timer(1, unit="ns")
        cocotb.start_soon(Clock(dut.i_clk, CLOCK_NS, unit="ns").start())
        for name in ("i_release_valid", "i_release", "i_discard_valid", "i_discard", "i_link_ready", "i_link_rvalid"):
            getattr(dut, name).value = 0
        dut.i_link_next.value = 0
        dut.i_link_uncorrectable.value = 0
        dut.i_free_ready.value = 0
        for _ in range(5):
            await FallingEdge(dut.i_clk)
        dut.i_rst_n.value = 1

    def pending(self):
        return any(chain.freed != chain.expected() for chain in self.chains)

    async def step(self):
        dut = self.dut
        await FallingEdge(dut.i_clk)
        self.cycle += 1
        assert self.cycle < self.max_cycles, f"watchdog: {self.cycle} cycles"

        # Inputs
        release = self.inputs[False][0] if self.inputs[False] else None
        discard = self.inputs[True][0] if self.inputs[True] else None
        dut.i_release_valid.value = int(release is not None)
        dut.i_release.value = self.pack(release) if release else 0
        dut.i_discard_valid.value = int(discard is not None)
        dut.i_discard.value = self.pack(discard) if discard else 0

        # Link memory and free port
        link_ready = int(self.rng.random() < self.link_ready)
        free_ready = int(self.rng.random() < self.free_ready)
        dut.i_link_ready.value = link_ready
        dut.i_free_ready.value = free_ready
        if self.responses and self.responses[0][0] == self.cycle:
            _, data, bad = self.responses.popleft()
            dut.i_link_rvalid.value = 1
            dut.i_link_next.value = data
            dut.i_link_uncorrectable.value = bad
        else:
            dut.i_link_rvalid.value = 0
            dut.i_link_next.value = self.rng.getrandbits(self.page_w)
            dut.i_link_uncorrectable.value = 0

        await Timer(1, unit="ns")

        if read(dut.o_uncorrectable):
            self.uncorrectable_pulses += 1

        # Chains taken
        if release and read(dut.o_release_ready):
            self.inputs[False].popleft()
        if discard and read(dut.o_discard_ready):
            self.inputs[True].popleft()

        # Link reads: only pages of a chain in progress, never its last page
        if read(dut.o_link_valid) and link_ready:
            page = read(dut.o_link_page)
            chain = self.owner.get(page)
            assert chain is not None, f"cycle {self.cycle}: read of page {page:#x} outside every chain"
            position = chain.pages.index(page)
            assert not chain.head_only and position < len(chain.pages) - 1, (
                f"cycle {self.cycle}: read of page {page:#x} that needs no read"
            )
            assert chain.bad_read is None or position <= chain.bad_read, f"cycle {self.cycle}: walk went on after an error"
            bad = int(page in self.bad_reads)
            self.responses.append((self.cycle + LINK_READ_LATENCY, self.memory[page], bad))
            self.reads += 1

        # Frees: each page once, the head last
        if read(dut.o_free_valid) and free_ready:
            page = read(dut.o_free_page)
            chain = self.owner.get(page)
            assert chain is not None, f"cycle {self.cycle}: free of page {page:#x} outside every chain"
            assert page not in chain.freed, f"cycle {self.cycle}: page {page:#x} freed twice"
            expected = chain.expected()
            assert page in expected, f"cycle {self.cycle}: page {page:#x} should not be freed"
            if page == chain.head:
                assert len(chain.freed) == len(expected) - 1, (
                    f"cycle {self.cycle}: head {page:#x} freed before {len(expected) - 1 - len(chain.freed)} pages"
                )
            chain.freed.append(page)
            del self.owner[page]
            self.used.discard(page)
            self.freed += 1

    async def finish(self, limit):
        start = self.cycle
        while self.pending() or self.inputs[False] or self.inputs[True]:
            await self.step()
            assert self.cycle - start < limit, "watchdog: chains not all freed"
        for _ in range(LINK_READ_LATENCY + 4):
            await self.step()
        assert not read(self.dut.o_busy), "still busy with nothing to do"
        for chain in self.chains:
            assert sorted(chain.freed) == sorted(chain.expected()), f"chain at {chain.head:#x} not fully freed"
            assert chain.freed[-1] == chain.head

    def report(self, label):
        self.dut._log.info(
            f"{label}: {self.cycle} cycles, {len(self.chains)} chains, {self.reads} reads, {self.freed} pages freed"
        )


@cocotb.test()
async def chains_with_backpressure(dut):
    """Chains of 1 to 300 pages, head-only releases and discards, under link and free backpressure."""
    bench = Bench(dut, link_ready=0.6, free_ready=0.7)
    await bench.reset()
    lengths = [1, 2, 3, 300] + [bench.rng.randint(1, 300) for _ in range(20)] + [bench.rng.randint(1, 8) for _ in range(30)]
    for length in lengths:
        choice = bench.rng.random()
        bench.add_chain(length, head_only=choice < 0.2 and length > 1, discard=0.2 <= choice < 0.5)
    busy_seen = False
    while bench.inputs[False] or bench.inputs[True]:
        await bench.step()
        busy_seen |= bool(read(dut.o_busy))
        if bench.cycle % 2000 == 0:
            bench.report("progress")
    assert busy_seen
    await bench.finish(limit=40_000)
    bench.report("backpressure")


@cocotb.test()
async def uncorrectable_read(dut):
    """An uncorrectable read stops its walk, the head still comes back and the other chains go on."""
    bench = Bench(dut, link_ready=0.8, free_ready=0.9)
    await bench.reset()
    bench.add_chain(40, bad_read=10)
    bench.add_chain(25)
    bench.add_chain(12, bad_read=0, discard=True)
    bench.add_chain(30)
    bench.add_chain(5, bad_read=3)
    await bench.finish(limit=5_000)
    bench.report("uncorrectable")
    assert bench.uncorrectable_pulses == 3, f"{bench.uncorrectable_pulses} uncorrectable pulses for 3 errors"


@cocotb.test()
async def page_rate(dut):
    """Several chains in flight give about one page per cycle with no backpressure."""
    bench = Bench(dut, link_ready=1.0, free_ready=1.0)
    await bench.reset()
    for _ in range(24):
        bench.add_chain(bench.rng.randint(20, 60), discard=bench.rng.random() < 0.5)
    total = sum(len(chain.pages) for chain in bench.chains)
    start = bench.cycle
    while bench.pending():
        await bench.step()
        assert bench.cycle - start < 10 * total, "watchdog: page rate"
    rate = total / (bench.cycle - start)
    bench.report("rate")
    dut._log.info(f"rate: {total} pages in {bench.cycle - start} cycles, {rate:.3f} per cycle")
    assert rate >= 0.9, f"reclaim gave {rate:.3f} pages per cycle"
    await bench.finish(limit=100)
