# Bank power manager unit tests

import heapq
import os
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, Timer

from power_model import AWAKE, DRAINING, OFF, WAKING, PowerModel, Settings

CLOCK_NS = 10
STATE_W = 2


def field(value, item, width):
    return (value >> (item * width)) & ((1 << width) - 1)


def pack(values, width):
    word = 0
    for item, value in enumerate(values):
        word |= (value & ((1 << width) - 1)) << (item * width)
    return word


def bits(mask):
    return [b for b in range(mask.bit_length()) if (mask >> b) & 1]


class Bench:
    """Drives the power manager as the allocator and write pipeline would, and checks it every cycle."""

    def __init__(self, dut, max_cycles=200_000):
        self.dut = dut
        self.rng = random.Random(int(os.environ.get("POWER_SEED", "1")))
        self.banks = len(dut.o_bank_awake)
        self.count_w = len(dut.i_bank_free_count) // self.banks
        self.pages = 1 << (self.count_w - 1)
        self.max_cycles = max_cycles
        self.model = PowerModel(self.banks, self.pages)
        self.settings = Settings.reset(self.pages)
        self.cycle = 0

        # Traffic knobs
        self.load = 0.0
        self.hold = (50, 200)
        self.conflict = 0.0
        self.linger = 4
        self.backlog = 8
        self.policy = "fullest"
        self.forced_request = False
        self.brief_empty = False

        # Page model of the allocator
        self.free = [self.pages] * self.banks
        self.live = []
        self.live_per_bank = [0] * self.banks
        self.busy_until = [0] * self.banks
        self.hold_busy = [False] * self.banks
        self.waiting = 0
        self.sequence = 0

        # Results
        self.lost = 0
        self.allocated = 0
        self.empty_stalls = 0
        self.brief_stalls = 0
        self.wait_cycles = 0
        self.previous = None
        self.previous_inputs = None
        self.wake_started = {}
        self.page_wait = (0, 0, 0)
        self.offer = 0
        self.offer_pops = []

    def log(self, message):
        self.dut._log.info(f"cycle {self.cycle}: {message}")

    async def start(self, settings=None, reset_cycles=4):
        dut = self.dut
        dut.i_clk.value = 0
        dut.i_rst_n.value = 0
        self.drive_idle()
        await Timer(1, unit="ns")
        cocotb.start_soon(Clock(dut.i_clk, CLOCK_NS, unit="ns").start())
        await self.reset(settings, reset_cycles)

    def drive_idle(self):
        dut = self.dut
        dut.i_settings.value = self.settings.pack()
        dut.i_bank_free_count.value = pack(self.free, self.count_w)
        dut.i_data_busy.value = 0
        dut.i_link_busy.value = 0
        dut.i_list_busy.value = 0
        dut.i_alloc_stall.value = 0
        dut.i_alloc_available.value = 0
        dut.i_alloc_exhausted.value = 0
        dut.i_alloc_wake.value = 0

    async def reset(self, settings=None, cycles=4):
        """Core reset: the allocator frees every page, and the model restarts."""
        if settings is not None:
            self.apply(settings)
        self.free = [self.pages] * self.banks
        self.live = []
        self.live_per_bank = [0] * self.banks
        self.busy_until = [0] * self.banks
        self.waiting = 0
        self.previous = None
        self.previous_inputs = None
        self.wake_started = {}
        self.page_wait = (0, 0, 0)
        # Start with the reset allocation set on offer, as the bench leaves out the allocator's cache fill
        self.offer = (1 << self.model.min_awake(self.settings)) - 1
        self.offer_pops = []
        # The next step releases the reset and checks the reset state
        for _ in range(cycles):
            await FallingEdge(self.dut.i_clk)
            self.dut.i_rst_n.value = 0
            self.drive_idle()
            self.model.reset(self.settings)
        self.log(f"reset with {self.settings}, {self.model.count} banks awake")

    def apply(self, settings):
        """Commit new active settings from the next cycle on, legal ones only, as the register unit checks them."""
        problems = settings.problems(self.banks)
        assert not problems, f"test error: settings {settings} fail {problems}"
        if settings != self.settings:
            self.log(f"commit {settings}")
        self.settings = settings

    def read(self):
        dut = self.dut
        states_word = dut.o_bank_state.value.to_unsigned()
        awake = dut.o_bank_awake.value.to_unsigned()
        return {
            "awake": awake,
            "draining": dut.o_bank_draining.value.to_unsigned(),
            "waking": dut.o_bank_waking.value.to_unsigned(),
            "shutdown": dut.o_bank_shutdown.value.to_unsigned(),
            "restart": dut.o_bank_restart.value.to_unsigned(),
            "count": bin(awake).count("1"),
            "states": [field(states_word, b, STATE_W) for b in range(self.banks)],
        }

    def compare(self, seen):
        expected = self.model.outputs()
        if seen != expected:
            model = self.model
            inner = {name: getattr(model, name) for name in ("settle", "dwell", "above_drain", "below_wake",
                                                           "pressure", "pending", "request", "total")}
            rtl = {}
            for name in ("settle_r", "dwell_count_r", "above_drain_r", "below_wake_r", "pressure_count_r",
                         "pressure_pending_r", "wake_request_r", "below_sum_r", "alloc_sum_r"):
                try:
                    rtl[name] = getattr(self.dut, name).value.to_unsigned()
                except (AttributeError, ValueError):
                    rtl[name] = "?"
            self.log(f"model {inner}")
            self.log(f"rtl {rtl}")
            raise AssertionError(
                f"cycle {self.cycle}: power state differs from the model\n  seen     {self.show(seen)}\n"
                f"  expected {self.show(expected)}\n  recent events {self.model.events[-4:]}"
            )

    def show(self, out):
        states = "".join("-wAD"[s] for s in out["states"])
        return (f"count {out['count']} states {states} restart {out['restart']:#x} shutdown {out['shutdown']:#x}")

    def check_invariants(self, seen):
        """Checks of the brief that stand apart from the model."""
        allocation = seen["awake"] & ~seen["draining"]
        assert allocation & (seen["waking"] | seen["shutdown"]) == 0, f"cycle {self.cycle}: allocation set {seen}"
        assert seen["draining"] & ~seen["awake"] == 0
        assert 2 <= seen["count"] <= self.banks
        assert seen["awake"] == (1 << seen["count"]) - 1, f"cycle {self.cycle}: awake banks not 0 to A-1"
        for bank in range(self.banks):
            state = seen["states"][bank]
            assert (state == AWAKE or state == DRAINING) == bool((seen["awake"] >> bank) & 1)
            assert (state == WAKING) == bool((seen["waking"] >> bank) & 1)
            assert (state == OFF) == bool((seen["shutdown"] >> bank) & 1)
        if seen["draining"]:
            assert seen["draining"] == 1 << (seen["count"] - 1), f"cycle {self.cycle}: only the top bank drains"
        if self.previous is None:
            return
        before = self.previous
        free, busy = self.previous_inputs
        for bank in bits(seen["shutdown"] & ~before["shutdown"]):
            assert seen["restart"] == 1 << bank, f"cycle {self.cycle}: no restart pulse at shutdown of bank {bank}"
            assert free[bank] == self.pages and not busy[bank] and self.live_per_bank[bank] == 0, (
                f"cycle {self.cycle}: bank {bank} shut down with {self.live_per_bank[bank]} pages live or busy"
            )
        for bank in bits(seen["waking"] & ~before["waking"]):
            self.wake_started[bank] = (self.cycle, self.settings.wake_latency)
        for bank in bits(before["waking"] & ~seen["waking"]):
            start, latency = self.wake_started.pop(bank)
            assert self.cycle - start == latency, f"bank {bank} woke in {self.cycle - start} cycles, not {latency}"

    def check_write_wait(self, seen):
        """Bank write waits: the waited-on cycle's available banks in the allocation set."""
        available, wait, _ = self.page_wait
        allocation = seen["awake"] & ~seen["draining"]
        expected = available & allocation if wait else 0
        got = self.dut.o_bank_write_wait.value.to_unsigned()
        assert got == expected, f"cycle {self.cycle}: bank write wait {got:#x}, expected {expected:#x}"

    def allocation_mask(self, seen):
        return seen["awake"] & ~seen["draining"]

    def allocation_banks(self, seen):
        return [b for b in range(self.banks) if (seen["awake"] >> b) & 1 and not (seen["draining"] >> b) & 1]

    async def step(self):
        dut = self.dut
        await FallingEdge(dut.i_clk)
        self.cycle += 1
        assert self.cycle < self.max_cycles, f"watchdog: {self.cycle} cycles"
        seen = self.read()
        self.compare(seen)
        self.check_invariants(seen)
        self.check_write_wait(seen)

        # Cells arrive at the offered load and wait in a short backlog
        if self.rng.random() < self.load:
            if self.waiting < self.backlog:
                self.waiting += 1
            else:
                self.lost += 1

        # Place the oldest waiting cell like the write pipeline, from the allocator's offer, which
        # it registers from the allocation set and the drain start of the cycle before
        wait = 0
        request = int(self.forced_request)
        allocation = bits(self.offer)
        assert self.offer & ~self.allocation_mask(seen) == 0, f"cycle {self.cycle}: offer outside the set"
        choice = None
        brief = 0
        if self.waiting and self.brief_empty and not request:
            brief = 1
            self.brief_stalls += 1
        elif self.waiting:
            candidates = [b for b in allocation if self.free[b] > 0]
            if not candidates:
                request = 1
                self.empty_stalls += 1
            elif self.rng.random() < min(1.0, self.conflict * 2 / len(allocation)):
                wait = 1
                self.wait_cycles += 1
            else:
                if self.policy == "fullest":
                    choice = max(candidates, key=lambda b: (self.free[b], -b))
                elif self.policy == "lowest":
                    choice = min(candidates)
                elif self.policy == "highest":
                    choice = max(candidates)
                else:
                    choice = self.rng.choice(candidates)
                self.waiting -= 1

        # One free a cycle, the earliest due
        freed = None
        if self.live and self.live[0][0] <= self.cycle:
            _, _, freed = heapq.heappop(self.live)
            assert (seen["awake"] >> freed) & 1, f"cycle {self.cycle}: free into bank {freed} that is not awake"

        # Accesses pending: the cell write and the walker read before a free
        for bank in (choice, freed):
            if bank is not None:
                self.busy_until[bank] = max(self.busy_until[bank], self.cycle + self.rng.randint(1, self.linger))
        busy = [int(self.cycle < self.busy_until[b] or self.hold_busy[b]) for b in range(self.banks)]
        free = list(self.free)

        dut.i_rst_n.value = 1
        dut.i_settings.value = self.settings.pack()
        dut.i_bank_free_count.value = pack(free, self.count_w)
        # A cell waits for a bank slot, for a wake with no free page in the allocation set, or while
        # the caches are briefly empty, which is neither. The power manager registers the split, so
        # the model takes the previous cycle's waits.
        if request:
            wait = 0
        available = 0
        if not request and not brief:
            available = sum(1 << b for b in allocation if self.free[b] > 0)
        dut.i_data_busy.value = pack(busy, 1)
        dut.i_link_busy.value = 0
        dut.i_list_busy.value = 0
        dut.i_alloc_stall.value = int(bool(wait or request or brief))
        dut.i_alloc_available.value = available
        dut.i_alloc_exhausted.value = int(bool(request))
        await Timer(1, unit="ns")
        drain_start = dut.o_bank_drain_start.value.to_unsigned()
        _, last_wait, last_request = self.page_wait
        self.model.step(free, busy, last_wait, last_request, self.settings)
        self.page_wait = (available, wait, request)
        assert drain_start == self.model.drain_start, (
            f"cycle {self.cycle}: drain start {drain_start:#x}, model {self.model.drain_start:#x}"
        )
        if choice is not None and (drain_start >> choice) & 1:
            self.offer_pops.append((self.cycle, choice))
        self.offer = self.allocation_mask(seen) & ~drain_start

        # Counts seen from the next cycle on
        if choice is not None:
            self.free[choice] -= 1
            self.live_per_bank[choice] += 1
            self.allocated += 1
            self.sequence += 1
            heapq.heappush(self.live, (self.cycle + self.rng.randint(*self.hold), self.sequence, choice))
        if freed is not None:
            self.free[freed] += 1
            self.live_per_bank[freed] -= 1
        self.previous = seen
        self.previous_inputs = (free, busy)
        return seen

    async def run(self, cycles):
        for _ in range(cycles):
            await self.step()
        return self.read()

    async def run_until(self, condition, limit, what):
        for _ in range(limit):
            seen = await self.step()
            if condition(seen):
                return seen
        raise AssertionError(f"cycle {self.cycle}: {what} not reached within {limit} cycles")

    def events(self, kind, since=0):
        return [e for e in self.model.events if e[1] == kind and e[0] > since]

    def summary(self, name):
        seen = self.read()
        self.log(
            f"{name}: {seen['count']} awake, {self.allocated} allocated, {self.wait_cycles} wait cycles, "
            f"{self.empty_stalls} empty-set stalls, {self.lost} lost, {len(self.model.events)} power events"
        )


def quick(bench, **changes):
    """Reset settings with a short dwell and window, so drains happen within a test."""
    values = dict(vars(Settings.reset(bench.pages)))
    values.update(dwell=300, pressure_window=64, pressure_limit=16)
    values.update(changes)
    return Settings(**values)


@cocotb.test()
async def idle_settle(dut):
    """From every bank awake down to the minimum, one drain and shutdown at a time."""
    bench = Bench(dut)
    await bench.start(quick(bench, min_awake=bench.banks))
    await bench.run(50)
    assert bench.read()["count"] == bench.banks
    bench.apply(quick(bench))
    limit = (bench.banks - 2) * 400 + 200
    await bench.run_until(lambda s: s["count"] == 2 and not s["draining"], limit, "minimum awake count")
    shutdowns = [e[2] for e in bench.events("shutdown")]
    assert shutdowns == list(range(bench.banks - 1, 1, -1)), f"shutdown order {shutdowns}"
    await bench.run(1000)
    assert bench.read()["count"] == 2
    bench.summary("idle_settle")


@cocotb.test()
async def idle_settle_reset_dwell(dut):
    """Settling with the reset settings, light traffic that leaves the banks nearly empty."""
    bench = Bench(dut)
    await bench.start()
    bench.apply(Settings(**{**vars(Settings.reset(bench.pages)), "min_awake": 4}))
    await bench.run_until(lambda s: s["count"] == 4, 2000, "four banks awake")
    bench.apply(Settings.reset(bench.pages))
    bench.load, bench.hold = 0.05, (20, 60)
    await bench.run_until(lambda s: s["count"] == 2 and not s["draining"], 2 * (0x1000 + 400), "minimum")
    bench.summary("idle_settle_reset_dwell")


@cocotb.test()
async def load_ramp(dut):
    """A rising load wakes banks in order, each after the previous one is up."""
    bench = Bench(dut)
    await bench.start(quick(bench, dwell=20_000))
    bench.hold = (8000, 9000)
    for step in range(1, 9):
        bench.load = 0.83 * step / 8
        await bench.run(900)
    seen = await bench.run(3000)
    wakes = [e[2] for e in bench.events("wake")]
    assert wakes == list(range(2, 2 + len(wakes))), f"wake order {wakes}"
    assert seen["count"] >= 3, f"only {seen['count']} banks awake at full load"
    assert not bench.events("drain"), "drain during the ramp"
    assert bench.empty_stalls == 0, f"{bench.empty_stalls} cycles with an empty allocation set"
    bench.summary("load_ramp")


@cocotb.test()
async def load_step(dut):
    """A step from 20% to full load: the reset watermark keeps the allocation set from running empty."""
    bench = Bench(dut)
    await bench.start()
    bench.hold = (6000, 7000)
    bench.load = 0.17
    await bench.run(4000)
    before = bench.read()["count"]
    bench.load = 0.83
    await bench.run(8000)
    after = bench.read()["count"]
    assert after > before, f"no wake after the step ({before} to {after})"
    assert bench.empty_stalls == 0, f"{bench.empty_stalls} cycles with an empty allocation set"
    assert bench.lost == 0, f"{bench.lost} cells lost"
    assert all("low" in e[3] or "pressure" in e[3] for e in bench.events("wake")), bench.events("wake")
    bench.summary("load_step")


@cocotb.test()
async def pressure_wake(dut):
    """Writes that wait for bank slots wake a bank while free pages are plentiful."""
    bench = Bench(dut)
    await bench.start(quick(bench))
    bench.load, bench.hold, bench.conflict = 0.6, (20, 40), 0.5
    await bench.run_until(lambda s: s["count"] > 2, 2000, "pressure wake")
    wake = bench.events("wake")[0]
    assert wake[3] == ["pressure"], f"wake causes {wake[3]}"
    assert sum(bench.free[:2]) > bench.settings.wake_mark
    # With the load gone the pressure falls and the extra banks drain again
    bench.load, bench.conflict = 0.05, 0.0
    await bench.run_until(lambda s: s["count"] == 2 and not s["draining"], 20 * 400, "drain after pressure")
    bench.summary("pressure_wake")


@cocotb.test()
async def drain_waits_for_pages(dut):
    """Shutdown only after every page of the drained bank is free and no access is pending."""
    bench = Bench(dut)
    await bench.start(quick(bench, min_awake=3))
    bench.policy = "random"
    # Fill part of bank 2 with long-lived pages, then lower the minimum
    bench.load, bench.hold = 0.6, (2500, 2600)
    await bench.run(2600)
    bench.load = 0.0
    held = bench.live_per_bank[2]
    assert held > 0
    bench.apply(quick(bench))
    await bench.run_until(lambda s: s["draining"] != 0, 1500, "drain start")
    draining_bank = bits(bench.read()["draining"])[0]
    assert draining_bank == 2
    await bench.run_until(lambda s: bench.live_per_bank[2] == 0, 4000, "pages of bank 2 freed")
    # Hold an access pending on the bank after its last free
    bench.hold_busy[2] = True
    await bench.run(200)
    assert bench.read()["draining"] == 1 << 2, "bank shut down with an access pending"
    bench.hold_busy[2] = False
    await bench.run_until(lambda s: (s["shutdown"] >> 2) & 1, 50, "shutdown")
    bench.log(f"bank 2 held {held} pages at the drain start")
    bench.summary("drain_waits_for_pages")


@cocotb.test()
async def drain_start_pop(dut):
    """A page taken from the drained bank in the cycle of its drain start delays the shutdown until it is free."""
    bench = Bench(dut)
    await bench.start(quick(bench, min_awake=3))
    bench.policy = "highest"
    bench.load, bench.hold = 1.0, (20, 40)
    await bench.run(200)
    bench.apply(quick(bench))
    seen = await bench.run_until(lambda s: s["draining"] != 0, 2000, "drain start")
    assert bench.offer_pops, "no page taken from the bank in its drain start cycle"
    cycle, bank = bench.offer_pops[-1]
    assert seen["draining"] == 1 << bank
    live = bench.live_per_bank[bank]
    bench.log(f"cycle {cycle}: page of bank {bank} taken at its drain start, {live} pages of the bank live")
    assert live > 0
    await bench.run_until(lambda s: (s["shutdown"] >> bank) & 1, 1000, "shutdown")
    assert bench.live_per_bank[bank] == 0
    bench.summary("drain_start_pop")


@cocotb.test()
async def drain_return(dut):
    """A load rise during a drain returns the draining bank to service instead of waking another."""
    bench = Bench(dut)
    await bench.start(quick(bench, min_awake=4))
    bench.load, bench.hold = 0.5, (3000, 3200)
    await bench.run(3300)
    bench.load = 0.1
    bench.apply(quick(bench, min_awake=2, dwell=100))
    seen = await bench.run_until(lambda s: s["draining"] != 0, 2000, "drain start")
    top = seen["count"] - 1
    drained_at = bench.cycle

    # Raise the mark to just under the free pages of the allocation set, then raise the load
    free = sum(bench.free[b] for b in bench.allocation_banks(seen))
    mark = max(free - 60, Settings.lowest_wake_mark(bench.settings.wake_latency))
    bench.apply(quick(bench, min_awake=2, dwell=100, wake_mark=mark, drain_mark=mark + 1))
    bench.load, bench.hold = 0.83, (6000, 6400)
    seen = await bench.run_until(lambda s: s["draining"] == 0, 1000, "return to service")
    assert seen["count"] == top + 1 and (seen["awake"] >> top) & 1, "drained bank did not return"
    undrain = bench.events("undrain")
    assert undrain and undrain[-1][3] == ["low"], f"return to service {undrain}"
    assert not bench.events("wake", since=drained_at), "bank woken while one was draining"
    assert not bench.events("shutdown", since=drained_at), "bank shut down with pages live"

    # The next wake is of the bank above, once the mark is reached again
    seen = await bench.run_until(lambda s: s["waking"] != 0 or s["count"] > top + 1, 4 * bench.pages, "next wake")
    assert bench.events("wake")[-1][2] == top + 1
    bench.summary("drain_return")


@cocotb.test()
async def wake_request(dut):
    """A cell that finds no page forces a wake at once, and requests during a wake add none."""
    bench = Bench(dut)
    await bench.start(quick(bench))
    await bench.run(20)
    # Caches briefly empty while the banks hold free pages: the waits wake no bank
    bench.load, bench.backlog = 1.0, 1_000_000
    bench.brief_empty = True
    since = bench.cycle
    await bench.run(200)
    bench.brief_empty = False
    bench.load, bench.backlog = 0.0, 8
    bench.waiting = 0
    assert bench.brief_stalls >= 190, f"only {bench.brief_stalls} cycles with briefly empty caches"
    assert not bench.events("wake", since), "briefly empty caches woke a bank"
    await bench.run(20)
    # An allocation set reported without free pages: the request alone wakes a bank, whatever the
    # free counts show
    bench.forced_request = True
    # The split of the page wait is registered at the first edge, the request at the second, and
    # the wake taken at the third: the same edges as behind the registered split of the top level
    await bench.run_until(lambda s: s["waking"] != 0, 4, "wake on request")
    bench.forced_request = False
    await bench.run(2)
    assert bench.events("wake")[-1][3] == ["request"]
    await bench.run_until(lambda s: s["count"] == 3, 200, "woken bank")
    # Exhaust the allocation set behind a long wake, so the set runs empty while a bank wakes
    latency = 600
    await bench.reset(quick(bench, wake_latency=latency, wake_mark=Settings.lowest_wake_mark(latency),
                            drain_mark=0x4000))
    bench.load, bench.hold, bench.backlog = 1.0, (100_000, 100_001), 1_000_000
    since = bench.cycle
    await bench.run_until(lambda s: s["waking"] != 0, 2 * 2 * bench.pages, "wake")
    await bench.run_until(lambda s: s["count"] == 3, latency + 10, "woken bank")
    await bench.run(20)
    assert bench.empty_stalls > 0, "the set never ran empty"
    assert len(bench.events("wake", since)) == 1, "requests during the wake woke another bank"
    bench.summary("wake_request")


@cocotb.test()
async def settings_limits(dut):
    """Minimum of every bank, zero latency and window, never-reached drain mark, zero dwell."""
    bench = Bench(dut)
    banks = bench.banks
    await bench.start(quick(bench, min_awake=banks))
    bench.load, bench.hold, bench.conflict = 0.83, (10, 3000), 0.3
    await bench.run(3000)
    assert bench.read()["count"] == banks and not bench.events("drain")

    # Zero latency wakes in the same edge, a zero window counts every wait
    edge = Settings(2, Settings.lowest_wake_mark(0), 0xFFFF, 0, 0, 0, 0)
    await bench.reset(edge)
    bench.load, bench.hold, bench.conflict = 0.5, (10, 20), 0.2
    await bench.run_until(lambda s: s["count"] == banks, 4000, "all banks by pressure")
    assert not bench.events("awake"), "a bank passed through waking with a zero latency"

    # Zero dwell with a drain mark just above the wake mark drains at once when idle
    bench.load, bench.conflict = 0.0, 0.0
    bench.apply(Settings(2, 27, 28, 0, 0, 4, 4))
    await bench.run_until(lambda s: s["count"] == 2 and not s["draining"], 400, "minimum")

    # Highest marks, longest dwell: a drain never starts, the mark wakes every bank
    top = Settings(2, 0xFFFE, 0xFFFF, 0xFFFFFF, 0x80, 0xFFFF, 0xFFFF)
    bench.apply(top)
    await bench.run_until(lambda s: s["count"] == banks, banks * 140, "all banks by the mark")
    await bench.run(600)
    assert not bench.events("drain", since=bench.cycle - 600)

    # Raise and lower the minimum under traffic
    bench.apply(quick(bench, min_awake=banks // 2 + 1))
    await bench.reset()
    bench.apply(quick(bench, min_awake=banks))
    bench.load, bench.hold = 0.3, (50, 100)
    await bench.run_until(lambda s: s["count"] == banks, banks * 140, "raised minimum")
    bench.apply(quick(bench, min_awake=3))
    await bench.run_until(lambda s: s["count"] == 3 and not s["draining"], banks * 500, "lowered minimum")
    bench.summary("settings_limits")


def random_settings(rng, banks, pages):
    latency = rng.choice([0, 1, 2, rng.randint(3, 64), rng.randint(64, 300)])
    wake_mark = Settings.lowest_wake_mark(latency) + rng.randint(0, 400)
    drain_mark = wake_mark + rng.randint(1, pages)
    window = rng.choice([0, 1, rng.randint(2, 40), rng.randint(40, 300)])
    limit = rng.randint(0, window)
    return Settings(
        min_awake=rng.randint(2, min(banks, 5)),
        wake_mark=wake_mark,
        drain_mark=drain_mark,
        dwell=rng.choice([0, 1, rng.randint(2, 50), rng.randint(50, 600)]),
        wake_latency=latency,
        pressure_limit=limit,
        pressure_window=window,
    )


@cocotb.test()
async def random_traffic(dut):
    """Random settings, commits, traffic phases, requests and resets from random initial state."""
    bench = Bench(dut)
    rng = bench.rng
    cycles = int(os.environ.get("POWER_CYCLES", "20000"))
    await bench.start(random_settings(rng, bench.banks, bench.pages))
    end = bench.cycle + cycles
    while bench.cycle < end:
        bench.load = rng.choice([0.0, 0.05, 0.3, 0.6, 0.83, 1.0])
        bench.hold = rng.choice([(5, 50), (200, 800), (1000, 4000)])
        bench.conflict = rng.choice([0.0, 0.0, 0.1, 0.4])
        bench.linger = rng.randint(1, 12)
        bench.policy = rng.choice(["fullest", "lowest", "random"])
        bench.forced_request = rng.random() < 0.05
        action = rng.random()
        if action < 0.3:
            bench.apply(random_settings(rng, bench.banks, bench.pages))
        elif action < 0.35:
            await bench.reset(random_settings(rng, bench.banks, bench.pages), cycles=rng.randint(1, 4))
        await bench.run(rng.randint(100, 2000))
        bench.forced_request = False
    kinds = {kind: len(bench.events(kind)) for kind in ("wake", "awake", "undrain", "drain", "shutdown")}
    bench.log(f"random_traffic events {kinds}")
    assert kinds["wake"] and kinds["drain"] and kinds["shutdown"], f"random run missed a transition: {kinds}"
    bench.summary("random_traffic")
