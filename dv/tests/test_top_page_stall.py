# Page stall with the buffer nearly free and with the awake banks full

import sys
from pathlib import Path

import cocotb
import pytest

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

from model.geometry import cells_of  # noqa: E402
from tb.admission import register  # noqa: E402
from tb.bench import run_top  # noqa: E402
from tb.env import TopEnv  # noqa: E402
from tb.power import BankMonitor, commit_settings  # noqa: E402
from tb.regs import IRQ_BITS  # noqa: E402
from tb.traffic import GREEN, YELLOW  # noqa: E402

STARTS = 4
ROUNDS = 30
MIN_AWAKE = 2
LIGHT_SLEEP_IDLE = 0x0040
PAGE_STALL = 1 << IRQ_BITS.index("PAGE_STALL")

# A pressure limit equal to its window can never be exceeded, so a pressure wake cannot hide a forced one
PRESSURE_WINDOW = 0x0100
PRESSURE_OFF = PRESSURE_WINDOW << 16 | PRESSURE_WINDOW


async def light_traffic(env, monitor, rounds):
    """A frame on every port at once, then short bursts of random frames on a few ports, each followed by an
    idle gap long enough for light sleep."""
    rng = env.rng
    ports = env.geometry.num_ports
    for src in range(ports):
        env.send(env.forwarding.frame(src, env.forwarding.random_map(0.2), rng.randint(60, 1518),
                                      class_id=rng.randrange(8)))
    await env.cycles(rng.randint(200, 400))
    peak = env.allocated_pages()
    for number in range(rounds):
        for src in rng.sample(range(ports), rng.randint(1, 3)):
            env.send(env.forwarding.frame(src, env.forwarding.random_map(0.2), rng.randint(60, 1518),
                                          class_id=rng.randrange(8), color=rng.choice([GREEN, YELLOW])))
        await env.cycles(rng.randint(40, 400))
        peak = max(peak, env.allocated_pages())
        if number % 10 == 9:
            env.log.info("round %d of %d at cycle %d: awake 0x%x, %d pages allocated at most, %d copies delivered",
                         number + 1, rounds, env.cycle(), monitor.awake, peak, env.model.stats.get("delivered", 0))
    return peak


async def no_stall_with_pages_free(dut, light_sleep_idle):
    env = TopEnv(dut, watchdog=600_000)
    monitor = BankMonitor(env)
    await env.start()
    await monitor.started()
    env.scheduler.enabled = True
    geometry = env.geometry
    minimum_mask = (1 << MIN_AWAKE) - 1
    findings = []

    for number in range(STARTS):
        if number:
            await env.core_reset()
        label = f"start {number + 1} of {STARTS}"

        # Start the traffic in the first open cycle, and apply light sleep and switch off pressure wakes meanwhile
        wakes = len(monitor.wakes)
        traffic = cocotb.start_soon(light_traffic(env, monitor, ROUNDS))
        await commit_settings(env, LIGHT_SLEEP_IDLE=light_sleep_idle, PRESSURE=PRESSURE_OFF)
        env.log.info("%s: light sleep idle %d from cycle %d, awake 0x%x", label, light_sleep_idle, env.cycle(),
                     monitor.awake)

        # Let the traffic end and drain
        peak = await traffic
        await env.drain(limit=60_000)

        # Read the stall count, the interrupt and the awake banks
        stall = await register(env, "STALL_CYCLES")
        irq = await register(env, "IRQ_STATUS")
        awake = await register(env, "BANK_AWAKE")
        woken = monitor.wakes[wakes:]
        env.log.info("%s: STALL_CYCLES %d, IRQ_STATUS 0x%x, BANK_AWAKE 0x%x, wakes %s, %d cycles with alloc_stall "
                     "and no bank available so far, %d pages allocated at most of %d in the %d minimum banks",
                     label, stall, irq, awake, woken, env.counters()["dry_stall"], peak,
                     MIN_AWAKE * geometry.pages_per_bank, MIN_AWAKE)
        if stall:
            findings.append(f"{label}: STALL_CYCLES reads {stall} with at most {peak} of {geometry.num_pages} pages "
                            "allocated")
        if irq & PAGE_STALL:
            findings.append(f"{label}: PAGE_STALL set (IRQ_STATUS 0x{irq:x}) with every page free")
        if woken:
            findings.append(f"{label}: banks woken with the minimum awake banks nearly free: {woken}")
        if awake != minimum_mask:
            findings.append(f"{label}: BANK_AWAKE reads 0x{awake:x}, 0x{minimum_mask:x} expected")

    stats = env.model.stats
    env.log.info("%d copies delivered, %d findings", stats.get("delivered", 0), len(findings))
    assert stats.get("delivered", 0) > 0, "no copy delivered"
    assert not findings, "; ".join(findings)


@cocotb.test()
async def no_stall_light_sleep_on(dut):
    await no_stall_with_pages_free(dut, LIGHT_SLEEP_IDLE)


@cocotb.test()
async def no_stall_light_sleep_off(dut):
    await no_stall_with_pages_free(dut, 0)


@pytest.mark.parametrize("which", ["small", "large"])
@pytest.mark.parametrize("case", ["no_stall_light_sleep_on", "no_stall_light_sleep_off"])
def test_top_page_stall_free(which, case):
    run_top(which, __file__, case)


# Page stall with the awake banks full
FILL_EXTRA_CELLS = 192
FILL_LENGTHS = (4000, 8000)
QUIET_CYCLES = 512
RESTORE_DWELL = 0x0100

# The lowest wake mark that the rule allows for this latency is above the pages of the two minimum banks, so the
# next bank starts to wake at the commit and the fill uses up the awake banks long before its wake ends
STALL_WAKE_LATENCY = 0x2000
STALL_WAKE_MARK = -(-83 * (STALL_WAKE_LATENCY + 32) // 100)
STALL_DRAIN_MARK = 0x2000


class ExhaustedStalls:
    """Counts the cycles in which a cell waits with no free page in the allocation set."""

    def __init__(self, env):
        self.env = env
        self.count = 0
        self.first = None
        self.last = None
        self.running = True
        cocotb.start_soon(self._run())

    async def _run(self):
        env = self.env
        top = env.top
        while self.running:
            await env.edge
            if not env.ports_open(env.cycle()):
                continue
            if int(top.alloc_stall.value) and int(top.alloc_exhausted.value):
                cycle = env.cycle()
                self.count += 1
                self.first = cycle if self.first is None else self.first
                self.last = cycle


def fill_frames(env, cells):
    """Green best-effort unicast frames of 4,000 to 8,000 bytes over every port and several queues, until they hold
    the given number of cells."""
    rng = env.rng
    ports = env.geometry.num_ports
    frames = []
    total = 0
    number = 0
    while total < cells:
        src = number % ports
        dst = (src + 1 + number // ports) % ports
        spec = env.forwarding.unicast(src, dst, rng.randint(*FILL_LENGTHS), class_id=rng.randrange(6), color=GREEN)
        frames.append(spec)
        total += cells_of(len(spec.data))
        number += 1
    return frames, total


@cocotb.test()
async def stall_with_awake_banks_full(dut):
    env = TopEnv(dut, watchdog=200_000)
    monitor = BankMonitor(env)
    await env.start()
    await monitor.started()
    geometry = env.geometry
    minimum_mask = (1 << MIN_AWAKE) - 1
    awake_pages = MIN_AWAKE * geometry.pages_per_bank

    # Start state and the stall interrupt
    await register(env, "IRQ_STATUS", value=0xFFFFFFFF)
    await register(env, "IRQ_ENABLE", value=PAGE_STALL)
    stall = await register(env, "STALL_CYCLES")
    awake = await register(env, "BANK_AWAKE")
    env.log.info("before the fill: STALL_CYCLES %d, BANK_AWAKE 0x%x", stall, awake)
    assert stall == 0, f"STALL_CYCLES reads {stall} before any traffic"
    assert awake == minimum_mask, f"BANK_AWAKE reads 0x{awake:x} before any traffic, 0x{minimum_mask:x} expected"

    # Power settings with a long wake, no pressure wake and no light sleep
    stalls = ExhaustedStalls(env)
    wakes = len(monitor.wakes)
    await commit_settings(env, MIN_AWAKE=MIN_AWAKE, WAKE_MARK=STALL_WAKE_MARK, DRAIN_MARK=STALL_DRAIN_MARK,
                          WAKE_LATENCY=STALL_WAKE_LATENCY, LIGHT_SLEEP_IDLE=0, PRESSURE=PRESSURE_OFF)
    committed = env.cycle()

    # Fill the awake banks with egress held, and a few frames more
    frames, cells = fill_frames(env, awake_pages + FILL_EXTRA_CELLS)
    monitor.start_recording()
    for spec in frames:
        env.send(spec)
    env.log.info("fill: %d frames of %d cells in all, %d pages in the %d awake banks", len(frames), cells,
                 awake_pages, MIN_AWAKE)
    while not env.sources_idle():
        await env.cycles(1024)
        env.log.info("fill at cycle %d: %d pages allocated, awake 0x%x, waking 0x%x, wakes %s, %d exhausted stall "
                     "cycles", env.cycle(), env.allocated_pages(), monitor.awake, monitor.waking,
                     monitor.wakes[wakes:], stalls.count)
    await monitor.wait_until(lambda: env.allocated_pages() >= cells, 4000, f"{cells} pages allocated")
    await env.cycles(QUIET_CYCLES)
    stalls.running = False
    allocations = monitor.stop_recording()
    woken = monitor.wakes[wakes:]
    env.log.info("fill stored by cycle %d: %d pages allocated, live pages by bank %s, wakes %s since the commit at "
                 "cycle %d, exhausted stall cycles %d from cycle %s to %s", env.cycle(), env.allocated_pages(),
                 monitor.live, woken, committed, stalls.count, stalls.first, stalls.last)

    # Cells waited, and the bank that ended the wait was woken
    assert stalls.count, "no cycle in which a cell waited with the awake banks full"
    assert woken, "no bank woke after the awake banks filled"
    wake_cycle, woken_bank = woken[0]
    assert not minimum_mask >> woken_bank & 1, f"bank {woken_bank} woken, which was already awake"
    assert wake_cycle <= stalls.last, f"bank {woken_bank} started to wake at cycle {wake_cycle}, after the stall"
    env.log.info("bank %d started to wake at cycle %d, %s the first cycle %d with no free page in the awake set",
                 woken_bank, wake_cycle, "before" if wake_cycle < stalls.first else "at or after", stalls.first)

    # The waiting cell goes to the woken bank once its wake latency is over
    later = [cycle for cycle, bank in allocations if bank == woken_bank]
    assert later, f"no page allocated in the woken bank {woken_bank}"
    env.log.info("first page in bank %d at cycle %d, %d cycles after its wake started, WAKE_LATENCY %d",
                 woken_bank, later[0], later[0] - wake_cycle, STALL_WAKE_LATENCY)
    assert later[0] - wake_cycle >= STALL_WAKE_LATENCY, (
        f"bank {woken_bank} took a page {later[0] - wake_cycle} cycles after its wake started, "
        f"WAKE_LATENCY is {STALL_WAKE_LATENCY}")
    assert stalls.last < later[0], f"a cell still waited at cycle {stalls.last}, after bank {woken_bank} took a page"

    # Registers after the stall
    stall = await register(env, "STALL_CYCLES")
    irq = await register(env, "IRQ_STATUS")
    awake = await register(env, "BANK_AWAKE")
    draining = await register(env, "BANK_DRAINING")
    free = await register(env, "FREE_PAGES")
    bank_free = [await register(env, "BANK_FREE", bank) for bank in range(MIN_AWAKE)]
    irq_line = int(dut.o_irq.value)
    env.log.info("after the stall: STALL_CYCLES %d for %d exhausted stall cycles, IRQ_STATUS 0x%x, o_irq %d, "
                 "BANK_AWAKE 0x%x, BANK_DRAINING 0x%x, FREE_PAGES %d, BANK_FREE of the first banks %s", stall,
                 stalls.count, irq, irq_line, awake, draining, free, bank_free)
    expected_awake = minimum_mask | 1 << woken_bank
    assert stall == stalls.count, f"STALL_CYCLES reads {stall}, {stalls.count} cycles with a cell waiting expected"
    assert irq & PAGE_STALL, f"PAGE_STALL clear after a stall, IRQ_STATUS 0x{irq:x}"
    assert irq_line, "o_irq low with PAGE_STALL set and enabled"
    assert awake & expected_awake == expected_awake, f"BANK_AWAKE reads 0x{awake:x}, 0x{expected_awake:x} expected"
    assert draining == 0, f"BANK_DRAINING reads 0x{draining:x} with the awake banks full"
    assert free == geometry.num_pages - cells, f"FREE_PAGES reads {free}, {geometry.num_pages - cells} expected"
    assert bank_free == [0] * MIN_AWAKE, f"BANK_FREE of the first banks reads {bank_free}, 0 expected"

    # Every copy was admitted and waits
    refused_copies = env.model.refused
    queued = env.model.stats.get("copies_queued", 0)
    assert not refused_copies, f"{len(refused_copies)} copies refused, first: {refused_copies[0].describe()}"
    assert queued == len(frames), f"{queued} copies queued of {len(frames)} frames"

    # Resume egress
    await env.drain(limit=60_000)
    delivered = env.model.stats.get("delivered", 0)
    assert delivered == len(frames), f"{delivered} copies delivered of {len(frames)} frames"

    # Back to the reset power settings with a short dwell, and the extra banks drain and shut down
    await commit_settings(env, WAKE_MARK=0x0100, DRAIN_MARK=0x0200, WAKE_LATENCY=0x0080, DWELL=RESTORE_DWELL)
    await monitor.wait_until(lambda: monitor.awake == minimum_mask, 2 * STALL_WAKE_LATENCY + 20_000,
                             "the extra banks shut down")
    awake = await register(env, "BANK_AWAKE")
    env.log.info("after the drain at cycle %d: BANK_AWAKE 0x%x, wakes %s, shutdowns %s, %d copies delivered",
                 env.cycle(), awake, monitor.wakes[wakes:], monitor.shutdowns, delivered)
    assert awake == minimum_mask, f"BANK_AWAKE reads 0x{awake:x} after the drain, 0x{minimum_mask:x} expected"


@pytest.mark.parametrize("which", ["small"])
def test_top_page_stall_full(which):
    run_top(which, __file__, "stall_with_awake_banks_full")
