# Page stall under light traffic with the buffer free

import sys
from pathlib import Path

import cocotb
import pytest

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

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
