# Page audit unit tests

import os
import random
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, Timer

from audit_model import AuditModel, Geometry

CLOCK_NS = 10
VERDICT_CYCLES = 3
IRQ_DOUBLE_ALLOC = 5
IRQ_DOUBLE_FREE = 6
IRQ_AUDIT_MISMATCH = 7
IRQ_SWEEP_DONE = 10
IRQ_SWEEP_BLOCKED = 11
IRQ_REBUILD_DONE = 13

# Frees wait this long after their page's allocation, as no frame is read back sooner
FREE_DELAY = 4

# A sweep or a rebuild must end within this many cycles, or the watchdog fails the test
SCAN_TIMEOUT = 20_000


def pack(values, width):
    word = 0
    for item, value in enumerate(values):
        word |= (value & ((1 << width) - 1)) << (item * width)
    return word


def unpack(word, width, count):
    return [(word >> (item * width)) & ((1 << width) - 1) for item in range(count)]


class Frame:

    def __init__(self, epoch, cells, leak):
        self.epoch = epoch
        self.cells = cells
        self.leak = leak
        self.pages = []


class Bench:
    """Drives the audit unit as the allocator, the write pipeline, the walkers and the register file would."""

    def __init__(self, dut, max_cycles=300_000):
        self.dut = dut
        self.rng = random.Random(int(os.environ.get("AUDIT_SEED", "1")))
        banks = len(dut.i_bank_awake)
        index_bits = len(dut.i_entry_index) // banks
        self.geometry = Geometry(banks, 1 << index_bits)
        self.bump_bits = len(dut.i_bump) // banks
        self.model = AuditModel(self.geometry)
        self.max_cycles = max_cycles
        self.cycle = 0
        self.in_reset = True
        self.failures = []

        # Allocator stand-in
        self.awake = [1] * banks
        self.bump = [0] * banks
        self.pool = [deque() for _ in range(banks)]
        self.entries = [deque() for _ in range(banks)]
        self.entry_waiting = [None] * banks
        self.free_verdicts = deque()
        self.count_flight = deque()
        self.count_checks = 0
        self.full_refusal_checks = 0
        self.alloc_times = {}
        self.free_count_offset = 0
        self.allocator_used = 0
        self.allocator_count = 0
        self.expect_mismatch = False

        # Traffic
        self.alloc_rate = 0.0
        self.free_rate = 0.0
        self.frame_rate = 0.0
        self.leak_rate = 0.0
        self.pool_target = 12
        self.active_banks = list(range(banks))
        self.frames = []
        self.open_frame = None
        self.inject = deque()
        self.checked_frees = 0
        self.checked_allocs = 0
        self.checked_entries = 0
        self.injected = 0

        # Sweep and rebuild
        self.sweep_ready_rate = 0.7
        self.swept = []
        self.forced_writers = set()
        self.push_ready_rate = 0.7
        self.rebuild_bank = None
        self.pushed = set()
        self.free_pushed = 0
        self.irq_seen = set()
        self.clear_faults()
        self.free_during_rebuild = deque()

    def log(self, message):
        self.dut._log.info(f"cycle {self.cycle}: {message}")

    def fail(self, message):
        self.log("error: " + message)
        self.failures.append(message)
        assert len(self.failures) < 20, "too many errors, stopping"

    async def start(self):
        dut = self.dut
        dut.i_clk.value = 0
        dut.i_rst_n.value = 0
        self.drive_idle()
        dut.i_sweep_timeout.value = 0x100000
        await Timer(1, unit="ns")
        cocotb.start_soon(Clock(dut.i_clk, CLOCK_NS, unit="ns").start())
        cocotb.start_soon(self.run())
        await self.reset(4)

    def drive_idle(self):
        dut = self.dut
        dut.i_bank_awake.value = pack(self.awake, 1)
        dut.i_bump.value = pack(self.bump, self.bump_bits)
        dut.i_alloc_valid.value = 0
        dut.i_alloc_page.value = 0
        dut.i_alloc_epoch.value = 0
        dut.i_alloc_chained.value = 1
        dut.i_free_valid.value = 0
        dut.i_free_page.value = 0
        dut.i_entry_valid.value = 0
        dut.i_entry_index.value = 0
        dut.i_free_count.value = self.geometry.pages
        dut.i_free_busy.value = 0
        dut.i_free_head.value = 0
        dut.i_sweep_start.value = 0
        dut.i_epoch_writer.value = 0
        dut.i_sweep_free_ready.value = 0
        dut.i_rebuild_start.value = 0
        dut.i_push_ready.value = 0

    async def reset(self, cycles):
        """Core reset: the allocator restarts its bump pointers, and every page is free."""
        self.in_reset = True
        await FallingEdge(self.dut.i_clk)
        self.dut.i_rst_n.value = 0
        self.bump = [0] * self.geometry.banks
        self.pool = [deque() for _ in range(self.geometry.banks)]
        self.entries = [deque() for _ in range(self.geometry.banks)]
        self.entry_waiting = [None] * self.geometry.banks
        self.free_verdicts.clear()
        self.count_flight.clear()
        self.alloc_times.clear()
        self.frames = []
        self.open_frame = None
        self.model.reset()
        self.clear_faults()
        self.allocator_used = 0
        self.allocator_count = 0
        self.drive_idle()
        for _ in range(cycles):
            await FallingEdge(self.dut.i_clk)
        self.dut.i_rst_n.value = 1
        self.in_reset = False
        self.log(f"reset released after {cycles} cycles")

    async def run(self):
        """Per-cycle driver: inputs change after each falling edge and are sampled at the next rising edge."""
        while True:
            await FallingEdge(self.dut.i_clk)
            self.cycle += 1
            assert self.cycle < self.max_cycles, "watchdog: cycle limit reached"
            if self.in_reset:
                continue
            self.observe()
            self.drive_cycle()

    # Outputs of this cycle

    def observe(self):
        dut = self.dut
        banks = self.geometry.banks
        self.take_faults()
        irq = int(dut.o_irq_event.value)
        for bit in range(16):
            if irq >> bit & 1:
                self.irq_seen.add(bit)
        if irq >> IRQ_AUDIT_MISMATCH & 1:
            self.log(f"audit mismatch raised: free count {int(dut.i_free_count.value)}, "
                     f"allocated {int(dut.o_audit_allocated.value)}, model {len(self.model.allocated)}")

        self.check_allocated()

        # Free verdicts, exactly three cycles after the request
        if self.free_verdicts and self.free_verdicts[0][0] == self.cycle:
            _, page, refused = self.free_verdicts.popleft()
            if int(dut.o_free_done.value) != 1 or int(dut.o_free_page.value) != page:
                self.fail(f"no verdict for the free of page {page:#x}")
            elif int(dut.o_free_refused.value) != int(refused):
                self.fail(f"free of page {page:#x}: refused {int(dut.o_free_refused.value)}, expected {int(refused)}")
            else:
                self.checked_frees += 1
                self.free_done(page, refused, int(dut.o_free_push.value) == 1)
        elif int(dut.o_free_done.value):
            self.fail("free verdict with no free in flight")

        # Cache entry verdicts, in order per bank
        done = int(dut.o_entry_done.value)
        refused = int(dut.o_entry_refused.value)
        indices = unpack(int(dut.o_entry_index.value), self.geometry.index_bits, banks)
        for bank in range(banks):
            if not done >> bank & 1:
                continue
            if not self.entries[bank]:
                self.fail(f"entry verdict in bank {bank} with no entry in flight")
                continue
            index, expected = self.entries[bank].popleft()
            if indices[bank] != index or (refused >> bank & 1) != int(expected):
                self.fail(f"entry of bank {bank} index {index}: verdict for {indices[bank]}, refused "
                          f"{refused >> bank & 1}, expected {int(expected)}")
                continue
            self.checked_entries += 1
            if not expected and bank != self.rebuild_bank:
                self.pool[bank].append(self.geometry.page(bank, index))

        # Rebuild pushes and end
        if int(dut.o_rebuild_done.value):
            self.rebuild_done(int(dut.o_rebuild_done.value))

        # Sweep frees taken in this cycle were presented as frees by drive_cycle

    def check_allocated(self):
        """Compare the allocated count with the model in every cycle."""
        while self.count_flight and self.count_flight[0][0] < self.cycle:
            self.count_flight.popleft()
        refusals = sum(1 for _, kind in self.count_flight if kind == "refusal")
        frees = len(self.count_flight) - refusals
        expected = self.model.reported_allocated(refusals, frees)
        allocated = int(self.dut.o_audit_allocated.value)
        self.count_checks += 1
        if refusals and len(self.model.allocated) + refusals + frees > self.geometry.pages:
            self.full_refusal_checks += 1
        if allocated != expected:
            self.fail(f"{allocated} pages marked allocated, model {expected} ({len(self.model.allocated)} allocated, "
                      f"{refusals} refused allocations and {frees} frees before their verdict)")

    def free_done(self, page, refused, push):
        bank = self.geometry.bank(page)
        if not refused:
            self.allocator_used -= 1
        if refused:
            if push:
                self.fail(f"refused free of page {page:#x} asks for a push")
            return
        if bank == self.rebuild_bank:
            if push:
                self.free_pushed += 1
                self.take_push(page, "free")
            return
        if push:
            self.fail(f"free of page {page:#x} asks for a push outside a rebuild")
        self.pool[bank].append(page)

    def take_push(self, page, source):
        bank = self.geometry.bank(page)
        if bank != self.rebuild_bank:
            self.fail(f"{source} push of page {page:#x} outside the bank under rebuild")
        elif page in self.pushed:
            self.fail(f"{source} push of page {page:#x}, which is already on a list")
        elif page in self.model.allocated:
            self.fail(f"{source} push of allocated page {page:#x}")
        elif self.geometry.index(page) >= self.bump[bank]:
            self.fail(f"{source} push of page {page:#x} at or above the bump pointer")
        self.pushed.add(page)

    def rebuild_done(self, mask):
        bank = self.rebuild_bank
        if bank is None or mask != 1 << bank:
            self.fail(f"rebuild done for banks {mask:#x}, bank {bank} under rebuild")
            return
        expected = self.model.free_below_bump(bank, self.bump[bank])
        missing = expected - self.pushed
        extra = self.pushed - expected
        if missing or extra:
            self.fail(f"rebuild of bank {bank}: free pages {sorted(missing)} not pushed, pages {sorted(extra)} "
                      f"pushed wrongly, bump {self.bump[bank]}")
        self.log(f"rebuild of bank {bank} done, {len(self.pushed)} pages on the lists, "
                 f"{self.free_pushed} of them pushed by frees")
        self.pool[bank] = deque(sorted(self.pushed))
        self.rebuild_bank = None

    # Inputs for the next edge

    def drive_cycle(self):
        dut = self.dut
        banks = self.geometry.banks
        model = self.model
        epoch = int(dut.o_epoch.value)
        dut.i_alloc_chained.value = 1
        dut.i_free_head.value = 0
        dut.i_alloc_valid.value = 0
        dut.i_free_valid.value = 0
        dut.i_sweep_free_ready.value = 0
        push_ready = int(self.rng.random() < self.push_ready_rate)
        dut.i_push_ready.value = push_ready
        if push_ready and int(dut.o_push_valid.value):
            self.take_push(int(dut.o_push_page.value), "scan")

        # The allocator's count is a register: it shows the events of earlier cycles only
        dut.i_free_count.value = self.geometry.pages - self.allocator_count + self.free_count_offset

        # Refill caches from the bump region through the entry check
        ready = int(dut.o_entry_ready.value)
        valid = [0] * banks
        index = [0] * banks
        for bank in range(banks):
            if self.entry_waiting[bank] is None and bank != self.rebuild_bank and self.awake[bank]:
                page = self.next_entry(bank)
                if page is not None:
                    self.entry_waiting[bank] = (self.geometry.index(page), model.entry(page))
            if self.entry_waiting[bank] is not None:
                valid[bank] = 1
                index[bank] = self.entry_waiting[bank][0]
                if ready >> bank & 1:
                    self.entries[bank].append(self.entry_waiting[bank])
                    self.entry_waiting[bank] = None
        dut.i_entry_valid.value = pack(valid, 1)
        dut.i_entry_index.value = pack(index, self.geometry.index_bits)

        # One allocation
        alloc = self.next_alloc(epoch)
        if alloc is not None:
            page, page_epoch = alloc
            refused = model.allocate(page, page_epoch)
            self.checked_allocs += 1
            if refused:
                self.count_flight.append((self.cycle + VERDICT_CYCLES, "refusal"))
            else:
                self.alloc_times[page] = self.cycle
            self.allocator_used += 1
            dut.i_alloc_valid.value = 1
            dut.i_alloc_page.value = page
            dut.i_alloc_epoch.value = page_epoch

        # The open frame stands for a cut-through writer of its epoch, and a test can hold one more
        writers = set(self.forced_writers)
        if self.open_frame is not None and self.open_frame.pages:
            writers.add(self.open_frame.epoch)
        dut.i_epoch_writer.value = sum(1 << epoch for epoch in writers)

        # One free: the sweep's, an injected one, or a frame's
        free = None
        if int(dut.o_sweep_free_valid.value) and self.rng.random() < self.sweep_ready_rate:
            free = int(dut.o_sweep_free_page.value)
            dut.i_sweep_free_ready.value = 1
            self.swept.append(free)
            if self.model.allocated.get(free) != 1 - epoch or free in self.live_pages():
                self.fail(f"sweep frees page {free:#x}, which is not a leaked page of epoch {1 - epoch}")
        else:
            free = self.next_free()
        if free is not None:
            refused = model.free(free)
            self.free_verdicts.append((self.cycle + VERDICT_CYCLES, free, refused))
            if not refused:
                self.count_flight.append((self.cycle + VERDICT_CYCLES, "free"))
            dut.i_free_valid.value = 1
            dut.i_free_page.value = free

        dut.i_bump.value = pack(self.bump, self.bump_bits)
        # The allocator counts every allocation it hands out and a free once its verdict accepts it
        self.allocator_count = self.allocator_used

    def leak(self, page):
        """Take a page out of its frame, so that no free races an injected fault on it."""
        for frame in self.frames:
            if page in frame.pages and len(frame.pages) > 1:
                frame.pages.remove(page)
                return
        # A frame's last page stays with it; the frame then never ends, which no check here needs
        for frame in self.frames:
            if page in frame.pages:
                self.frames.remove(frame)
                return

    def live_pages(self):
        frames = self.frames + ([self.open_frame] if self.open_frame is not None else [])
        return {page for frame in frames for page in frame.pages}

    def next_entry(self, bank):
        if self.inject and self.inject[0][0] == "entry" and self.geometry.bank(self.inject[0][1]) == bank:
            return self.inject.popleft()[1]
        if len(self.pool[bank]) + len(self.entries[bank]) >= self.pool_target:
            return None
        if self.bump[bank] >= self.geometry.pages_per_bank:
            return None
        page = self.geometry.page(bank, self.bump[bank])
        self.bump[bank] += 1
        return page

    def next_alloc(self, epoch):
        if self.inject and self.inject[0][0] == "alloc":
            return self.inject.popleft()[1], epoch
        if self.rng.random() >= self.alloc_rate:
            return None
        frame = self.open_frame
        if frame is None:
            if self.rng.random() >= self.frame_rate:
                return None
            frame = Frame(epoch, self.rng.randint(1, 4), self.rng.random() < self.leak_rate)
            self.open_frame = frame
        candidates = [bank for bank in self.active_banks if self.pool[bank] and bank != self.rebuild_bank]
        if not candidates:
            return None
        page = self.pool[self.rng.choice(candidates)].popleft()
        if not frame.pages:
            # Take the audit's epoch of this cycle, which counts the frame from its first page
            frame.epoch = epoch
            self.dut.i_alloc_chained.value = 0
            self.model.live[frame.epoch] += 1
        frame.pages.append(page)
        if len(frame.pages) == frame.cells:
            self.frames.append(frame)
            self.open_frame = None
        return page, frame.epoch

    def next_free(self):
        if self.inject and self.inject[0][0] == "free":
            return self.inject.popleft()[1]
        if self.free_during_rebuild:
            page = self.free_during_rebuild.popleft()
            return page if page in self.model.allocated else None
        if not self.frames or self.rng.random() >= self.free_rate:
            return None
        frame = self.frames[self.rng.randrange(len(self.frames))]
        page = frame.pages[-1]
        if self.cycle - self.alloc_times.get(page, 0) < FREE_DELAY:
            return None
        if frame.leak and len(frame.pages) > 1:
            # Lose the page, as an uncorrectable link would, and leave it to the sweep
            frame.pages.pop()
            frame.leak = False
            return None
        frame.pages.pop()
        if not frame.pages:
            self.frames.remove(frame)
            self.dut.i_free_head.value = 1
            self.model.live[frame.epoch] -= 1
        return page

    # Test steps

    async def cycles(self, count):
        for _ in range(count):
            await FallingEdge(self.dut.i_clk)

    async def quiet(self, count=16):
        """Stop new allocations and frees, and let the pipelines drain."""
        saved = (self.alloc_rate, self.free_rate)
        self.alloc_rate = 0.0
        self.free_rate = 0.0
        await self.cycles(count)
        self.alloc_rate, self.free_rate = saved

    async def drain_frames(self):
        """Free every frame's pages in turn until no frame is left."""
        saved = (self.alloc_rate, self.frame_rate, self.free_rate)
        self.frame_rate = 0.0
        self.free_rate = 1.0
        start = self.cycle
        while self.frames or self.open_frame is not None:
            if self.open_frame is not None:
                self.alloc_rate = 1.0
            await self.cycles(1)
            assert self.cycle - start < SCAN_TIMEOUT, "watchdog: frames did not drain"
        self.alloc_rate, self.frame_rate, self.free_rate = saved

    def take_faults(self):
        """Count the faults of this cycle and keep the first since the last clear, as the register file does."""
        dut = self.dut
        self.fault_counts[0] += int(dut.o_fault_allocs.value)
        self.fault_counts[1] += int(dut.o_fault_free.value)
        if int(dut.o_fault_valid.value) and self.fault_capture is None:
            self.fault_capture = (int(dut.o_fault_page.value), bool(int(dut.o_fault_is_free.value)))
        if int(dut.o_audit_mismatch.value):
            self.mismatch_seen = True

    def clear_faults(self):
        self.fault_counts = [0, 0]
        self.fault_capture = None
        self.mismatch_seen = False

    def check_counts(self, label):
        dut = self.dut
        allocated = int(dut.o_audit_allocated.value)
        if allocated != len(self.model.allocated):
            self.fail(f"{label}: {allocated} pages marked allocated, model {len(self.model.allocated)}")
        counts = self.fault_counts
        if tuple(counts) != (self.model.double_allocs, self.model.double_frees):
            self.fail(f"{label}: faults {counts[0]} and {counts[1]}, model "
                      f"{self.model.double_allocs} and {self.model.double_frees}")
        if self.fault_capture != self.model.first_fault:
            self.fail(f"{label}: first fault {self.fault_capture}, expected {self.model.first_fault}")
        if int(dut.o_audit_mismatch.value) != int(self.expect_mismatch):
            self.fail(f"{label}: page-count audit mismatch {int(dut.o_audit_mismatch.value)}, "
                      f"expected {int(self.expect_mismatch)}")
        self.log(f"{label}: {allocated} pages allocated, faults {counts[0]} and {counts[1]}, "
                 f"{self.checked_allocs} allocations, {self.checked_frees} frees and "
                 f"{self.checked_entries} cache entries checked, allocated count checked in "
                 f"{self.count_checks} cycles")

    async def sweep(self, timeout=0x100000, writer_cycles=0):
        """Start a sweep and wait for its end; returns the status word fields. With writer_cycles, a writer of
        the old epoch stays active for that many cycles, and the sweep must not leave its wait meanwhile."""
        dut = self.dut
        old = int(dut.o_epoch.value)
        self.swept = []
        dut.i_sweep_timeout.value = timeout
        dut.i_sweep_start.value = 1
        if writer_cycles:
            self.forced_writers = {old}
        await self.cycles(1)
        dut.i_sweep_start.value = 0
        start = self.cycle
        if int(dut.o_epoch.value) == old:
            self.fail("sweep start did not flip the epoch")
        for _ in range(writer_cycles):
            await self.cycles(1)
            if int(dut.o_free_drain.value) or int(dut.o_sweep_free_valid.value):
                self.fail(f"sweep of epoch {old} left its wait while a writer of that epoch was active")
                break
        self.forced_writers = set()
        await self.cycles(1)
        while int(dut.o_sweep_busy.value):
            await self.cycles(1)
            assert self.cycle - start < SCAN_TIMEOUT, "watchdog: sweep did not end"
        await self.cycles(VERDICT_CYCLES + 1)
        status = {
            "done": int(dut.o_sweep_done.value),
            "blocked": int(dut.o_sweep_blocked.value),
            "freed": int(dut.o_sweep_freed.value),
        }
        self.log(f"sweep of epoch {old} ended after {self.cycle - start} cycles: {status}")
        return old, status

    async def rebuild(self, bank, during=None):
        """Cut the bank's lists, drop its cache and wait for the rebuild to push every free page."""
        dut = self.dut
        self.rebuild_bank = bank
        self.pushed = set()
        self.free_pushed = 0
        self.pool[bank] = deque()
        self.entry_waiting[bank] = None
        dut.i_rebuild_start.value = 1 << bank
        await self.cycles(1)
        dut.i_rebuild_start.value = 0
        start = self.cycle
        if during is not None:
            await during(self)
        while self.rebuild_bank is not None:
            await self.cycles(1)
            assert self.cycle - start < SCAN_TIMEOUT, "watchdog: rebuild did not end"
        if not int(dut.o_irq_event.value) >> IRQ_REBUILD_DONE & 1 and IRQ_REBUILD_DONE not in self.irq_seen:
            self.fail("no rebuild-done event")

    def finish_test(self):
        assert not self.failures, f"{len(self.failures)} errors, first: {self.failures[0]}"


async def new_bench(dut, banks=None):
    bench = Bench(dut)
    if banks is not None:
        bench.active_banks = list(range(min(banks, bench.geometry.banks)))
    await bench.start()
    return bench


def traffic(bench, alloc=0.9, free=0.9, frames=0.6, leak=0.0):
    bench.alloc_rate = alloc
    bench.free_rate = free
    bench.frame_rate = frames
    bench.leak_rate = leak


@cocotb.test()
async def random_traffic(dut):
    """Allocations and frees at up to one each per cycle over random pages, checked verdict by verdict."""
    bench = await new_bench(dut)
    cycles = int(os.environ.get("AUDIT_CYCLES", "3000"))
    traffic(bench, alloc=1.0, free=1.0, frames=1.0)
    bench.log(f"traffic over {len(bench.active_banks)} banks for {cycles} cycles")
    await bench.cycles(cycles)
    await bench.quiet()
    bench.check_counts("after traffic over every bank")
    bench.active_banks = bench.active_banks[:2]
    bench.log(f"traffic over two banks for {cycles} cycles")
    await bench.cycles(cycles)
    await bench.drain_frames()
    await bench.quiet()
    bench.check_counts("after every frame was freed")
    if len(bench.model.allocated) != 0:
        bench.fail(f"{len(bench.model.allocated)} pages still allocated")
    bench.finish_test()


@cocotb.test()
async def page_faults(dut):
    """Injected double allocations, double frees and live pages entering a cache are refused and captured."""
    bench = await new_bench(dut)
    traffic(bench, alloc=0.8, free=0.8)
    await bench.cycles(400)
    bench.log("inject a double free of a page that is in a cache")
    cached = next(bank for bank in range(bench.geometry.banks) if bench.pool[bank])
    page = bench.pool[cached][-1]
    bench.inject.append(("free", page))
    await bench.quiet()
    bench.check_counts("after a double free")
    for round_number in range(3):
        live = [page for frame in bench.frames for page in frame.pages]
        page = bench.rng.choice(live)
        bench.leak(page)
        bench.log(f"inject a double allocation of live page {page:#x}")
        bench.inject.append(("alloc", page))
        await bench.cycles(10)
        page = bench.rng.choice([page for frame in bench.frames for page in frame.pages])
        bench.leak(page)
        bench.log(f"inject a cache entry of live page {page:#x}, as a corrupt list pop would")
        bench.inject.append(("entry", page))
        await bench.cycles(10)
        bench.log("inject a second free of a page freed just before")
        freed = [p for p in range(bench.geometry.pages) if p not in bench.model.allocated
                 and bench.geometry.index(p) < bench.bump[bench.geometry.bank(p)]]
        bench.inject.append(("free", bench.rng.choice(freed)))
        await bench.cycles(10)
    await bench.quiet()
    # Each refused double allocation leaves the allocator one page short for good
    bench.expect_mismatch = True
    bench.check_counts("after injected faults")
    for bit in (IRQ_DOUBLE_ALLOC, IRQ_DOUBLE_FREE):
        if bit not in bench.irq_seen:
            bench.fail(f"no interrupt event {bit}")
    bench.log("clear the counts and the capture, then inject one more double free")
    bench.clear_faults()
    bench.model.double_allocs = 0
    bench.model.double_frees = 0
    bench.model.first_fault = None
    await bench.quiet()
    bench.check_counts("after the clear")
    freed = [p for p in range(bench.geometry.pages) if p not in bench.model.allocated
             and bench.geometry.index(p) < bench.bump[bench.geometry.bank(p)]]
    bench.inject.append(("free", freed[0]))
    await bench.quiet()
    bench.check_counts("after a double free past the clear")
    bench.finish_test()


@cocotb.test()
async def count_audit(dut):
    """A planted difference in the allocator's free count sets the sticky mismatch after the hold."""
    bench = await new_bench(dut)
    traffic(bench, alloc=0.8, free=0.8)
    await bench.cycles(300)
    await bench.quiet()
    bench.check_counts("before the planted difference")
    bench.log("plant a difference of one page for six cycles, within the hold")
    bench.free_count_offset = 1
    await bench.cycles(6)
    bench.free_count_offset = 0
    await bench.cycles(20)
    if bench.mismatch_seen:
        bench.fail("mismatch raised by a difference shorter than the hold")
    bench.log("plant a difference of one page for 40 cycles")
    bench.free_count_offset = -1
    await bench.cycles(40)
    bench.free_count_offset = 0
    await bench.cycles(4)
    if not bench.mismatch_seen or IRQ_AUDIT_MISMATCH not in bench.irq_seen:
        bench.fail("planted difference not reported")
    bench.irq_seen.discard(IRQ_AUDIT_MISMATCH)
    bench.mismatch_seen = False
    await bench.cycles(200)
    if bench.mismatch_seen or IRQ_AUDIT_MISMATCH in bench.irq_seen:
        bench.fail("mismatch reported again after the difference ended")
    bench.log(f"audit allocated {int(dut.o_audit_allocated.value)}")
    await bench.quiet()
    bench.check_counts("after the clear")
    bench.finish_test()


async def check_sweep(bench, timeout=0x100000, expect_blocked=False, writer_cycles=0):
    old = int(bench.dut.o_epoch.value)
    _, status = await bench.sweep(timeout, writer_cycles)
    swept = set(bench.swept)
    if expect_blocked:
        if not status["blocked"] or status["done"] or swept:
            bench.fail(f"sweep expected to block: {status}, {len(swept)} pages freed")
        if IRQ_SWEEP_BLOCKED not in bench.irq_seen:
            bench.fail("no sweep-blocked event")
        return
    if status["blocked"] or not status["done"]:
        bench.fail(f"sweep did not finish: {status}")
    awake = {bank for bank in range(bench.geometry.banks) if bench.awake[bank]}
    left = bench.model.leaked(old, awake, bench.bump) - bench.live_pages()
    if left or len(swept) != len(bench.swept):
        bench.fail(f"sweep left {len(left)} leaked pages of epoch {old}, freed {len(bench.swept) - len(swept)} twice")
    if status["freed"] != len(bench.swept):
        bench.fail(f"sweep status counts {status['freed']} pages, {len(bench.swept)} taken")
    if IRQ_SWEEP_DONE not in bench.irq_seen:
        bench.fail("no sweep-done event")
    bench.irq_seen.discard(IRQ_SWEEP_DONE)
    bench.log(f"sweep freed {len(swept)} leaked pages of epoch {old}")


@cocotb.test()
async def sweep_traffic(dut):
    """Repeated sweeps under traffic with live old-epoch frames and leaked pages."""
    bench = await new_bench(dut)
    for round_number in range(3):
        traffic(bench, alloc=0.9, free=0.5, frames=0.7, leak=0.3)
        await bench.cycles(600)
        traffic(bench, alloc=0.5, free=0.8, frames=0.5, leak=0.0)
        bench.log(f"sweep {round_number} with {len(bench.frames)} frames live")
        await check_sweep(bench)
        await bench.quiet()
        bench.check_counts(f"after sweep {round_number}")
    bench.log("a sweep with an old frame held past a short timeout ends blocked")
    traffic(bench, alloc=0.9, free=0.0, frames=0.7)
    await bench.cycles(50)
    await check_sweep(bench, timeout=200, expect_blocked=True)
    traffic(bench, alloc=0.9, free=0.8, frames=0.7)
    await bench.drain_frames()
    bench.log("the next sweep frees what the blocked one left")
    await check_sweep(bench)
    await check_sweep(bench)
    await bench.quiet()
    bench.check_counts("after the last sweep")
    bench.finish_test()


@cocotb.test()
async def sweep_writer_hold(dut):
    """A writer of the old epoch holds the sweep in its wait with no old frame live, under new-epoch traffic, and
    a writer that outlasts the timeout blocks it."""
    bench = await new_bench(dut)
    for round_number in range(2):
        traffic(bench, alloc=0.9, free=0.5, frames=0.7, leak=0.4)
        await bench.cycles(500)
        traffic(bench, alloc=0.9, free=0.8, frames=0.0)
        await bench.drain_frames()
        await bench.quiet()
        bench.log(f"sweep {round_number} with a writer of the old epoch for 300 cycles and no old frame")
        traffic(bench, alloc=0.9, free=0.8, frames=0.6)
        await check_sweep(bench, writer_cycles=300)
        await bench.quiet()
        bench.check_counts(f"after sweep {round_number}")
    bench.log("a writer held past a short timeout blocks the sweep")
    traffic(bench, alloc=0.9, free=0.5, frames=0.7, leak=0.4)
    await bench.cycles(300)
    traffic(bench, alloc=0.9, free=0.8, frames=0.0)
    await bench.drain_frames()
    await bench.quiet()
    await check_sweep(bench, timeout=200, expect_blocked=True, writer_cycles=400)
    traffic(bench, alloc=0.9, free=0.8, frames=0.7)
    await bench.drain_frames()
    await check_sweep(bench)
    await check_sweep(bench)
    await bench.quiet()
    bench.check_counts("after the last sweep")
    bench.finish_test()


@cocotb.test()
async def sweep_after_reset(dut):
    """Stale page state from before a core reset is never swept above the bump pointer."""
    bench = await new_bench(dut)
    bench.pool_target = bench.geometry.pages_per_bank
    traffic(bench, alloc=1.0, free=0.1, frames=1.0)
    cycles = min(3000, bench.geometry.pages // 2)
    bench.log(f"fill pages high in every bank for {cycles} cycles, then reset under traffic")
    await bench.cycles(cycles)
    await bench.reset(3)
    bench.pool_target = 12
    traffic(bench, alloc=0.9, free=0.5, frames=0.7, leak=0.4)
    await bench.cycles(400)
    traffic(bench, alloc=0.0, free=1.0, frames=0.0)
    await bench.drain_frames()
    bench.log(f"bump pointers after reset: {bench.bump}")
    await check_sweep(bench)
    await bench.quiet()
    bench.check_counts("after the sweep past a reset")
    if bench.model.allocated:
        bench.fail(f"{len(bench.model.allocated)} pages still allocated after the sweep")
    bench.finish_test()


@cocotb.test()
async def full_double_alloc(dut):
    """Every page allocated, then allocated pages again: the count stays at the page total in every cycle."""
    bench = await new_bench(dut)
    geometry = bench.geometry
    bench.pool_target = 0
    bench.bump = [geometry.pages_per_bank] * geometry.banks
    order = list(range(geometry.pages))
    bench.rng.shuffle(order)
    bench.log(f"allocate all {geometry.pages} pages, one a cycle")
    bench.inject.extend(("alloc", page) for page in order)
    while bench.inject:
        await bench.cycles(1)
    await bench.quiet()
    bench.check_counts("after every page was allocated")

    # The allocator stand-in hands out each page it holds twice as one more free page, so that its
    # free count stays at zero after the refused allocation
    for count, label in ((1, "one allocated page"), (2, "two allocated pages back to back")):
        pages = bench.rng.sample(order, count)
        bench.log(f"allocate {label} again: {[hex(page) for page in pages]}")
        bench.free_count_offset += count
        bench.inject.extend(("alloc", page) for page in pages)
        await bench.quiet()
        bench.check_counts(f"after allocating {label} again")

    bench.log("free a page and allocate another allocated page in the same cycle")
    freed = order.pop()
    bench.free_count_offset += 1
    bench.inject.extend((("alloc", order[0]), ("free", freed)))
    await bench.quiet()
    bench.check_counts("after a free beside a refused allocation")
    if bench.full_refusal_checks < 3 * VERDICT_CYCLES:
        bench.fail(f"the count was checked over the page total in {bench.full_refusal_checks} cycles only")
    bench.log(f"{bench.full_refusal_checks} cycles checked with a refused allocation over the page total")
    bench.finish_test()


async def frees_around_scan(bench):
    """Free pages of the bank under rebuild before, at and after the word the scan is reading."""
    scan = bench.dut.u_rebuild_scan
    bank = bench.rebuild_bank
    geometry = bench.geometry
    hits = {"before": 0, "at": 0, "after": 0}
    while bench.rebuild_bank is not None:
        word = int(scan.word_r.value)
        live = [(frame, page) for frame in bench.frames for page in frame.pages[1:] if geometry.bank(page) == bank]
        if live and not bench.free_during_rebuild:
            frame, page = bench.rng.choice(live)
            for kind, target in (("at", word), ("after", word + 1), ("before", word - 1)):
                near = [(f, p) for f, p in live if geometry.word(p) == target]
                if near:
                    frame, page = near[0]
                    hits[kind] += 1
                    break
            bench.free_during_rebuild.append(page)
            frame.pages.remove(page)
        await bench.cycles(1)
    bench.log(f"frees during the rebuild by scan position: {hits}")


@cocotb.test()
async def rebuild(dut):
    """A free-list rebuild pushes every free page below the bump pointer once, with frees racing the scan."""
    bench = await new_bench(dut)
    bench.pool_target = 40
    traffic(bench, alloc=0.9, free=0.5, frames=0.8)
    await bench.cycles(800)
    for bank in (1, 0):
        traffic(bench, alloc=0.9, free=0.0, frames=0.8)
        bench.log(f"cut bank {bank} with {len(bench.pool[bank])} pages in its cache and lists")
        await bench.rebuild(bank, during=frees_around_scan)
        traffic(bench, alloc=0.9, free=0.5, frames=0.8)
        await bench.cycles(300)
    bench.free_during_rebuild.clear()
    await bench.quiet()
    bench.check_counts("after the rebuilds")
    bench.finish_test()
