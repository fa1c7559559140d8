# Scrubber at its shortest interval while banks shut down and wake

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
from tb.traffic import TrafficLoop  # noqa: E402

ROUNDS = 4
FLOOR = 2
DWELL = 64
WAKE_LATENCY = 20
ERROR_IRQS = ("WALK_UNCORRECTABLE", "LIST_UNCORRECTABLE", "RECLAIM_UNCORRECTABLE", "SCRUB_UNCORRECTABLE",
              "LINK_CORRECTED", "DOUBLE_ALLOC", "DOUBLE_FREE", "AUDIT_MISMATCH")
ERROR_MASK = sum(1 << IRQ_BITS.index(name) for name in ERROR_IRQS)


class LightTraffic(TrafficLoop):
    """Random frames on a few ports at a time with idle gaps, until stopped."""

    async def _run(self):
        env = self.env
        rng = env.rng
        ports = env.geometry.num_ports
        while self.running:
            for src in rng.sample(range(ports), rng.randint(1, 3)):
                env.send(env.forwarding.frame(src, env.forwarding.random_map(0.2), rng.randint(60, 1518),
                                              class_id=rng.randrange(6)))
                self.sent += 1
            await env.cycles(rng.randint(20, 300))


async def fill_every_bank(env, monitor):
    """Hold frames with the scheduler off until a page of every bank has been allocated."""
    rng = env.rng
    ports = env.geometry.num_ports
    every = (1 << env.geometry.num_banks) - 1
    env.scheduler.enabled = False
    monitor.start_recording()
    used = 0
    seen = 0
    sent = 0
    while used != every:
        if sent > 2 * env.geometry.num_pages // 8:
            env.fail(f"{sent} frames held and banks 0x{every & ~used:x} still have no page allocated")
        for src in range(ports):
            if env.sources[src].count() < 2:
                env.send(env.forwarding.unicast(src, rng.randrange(ports), rng.randint(500, 1518),
                                                class_id=rng.randrange(6)))
                sent += 1
        await env.cycles(32)
        for _, bank in monitor.recording[seen:]:
            used |= 1 << bank
        seen = len(monitor.recording)
    monitor.stop_recording()
    env.log.info("%d frames sent with the scheduler off until every bank had a page, live pages per bank %s", sent,
                 monitor.live)
    env.scheduler.enabled = True


async def scrub_through_shutdown_and_wake(dut):
    env = TopEnv(dut, watchdog=800_000)
    monitor = BankMonitor(env)
    await env.start()
    await monitor.started()
    banks = env.geometry.num_banks
    every = (1 << banks) - 1
    traffic = LightTraffic(env)
    shutdowns = 0
    wakes = 0

    # Start the scrubber with every bank awake
    await commit_settings(env, SCRUB_INTERVAL=1, MIN_AWAKE=banks, DWELL=DWELL, WAKE_LATENCY=WAKE_LATENCY)
    await monitor.wait_until(lambda: monitor.awake == every and not monitor.waking, 20_000, f"all {banks} banks awake")
    passes_start = await register(env, "SCRUB_PASSES")
    env.log.info("scrubber at interval 1 with all %d banks awake at cycle %d", banks, env.cycle())

    for number in range(ROUNDS):
        # Spread pages over every bank, then let the extra banks drain and shut down
        await fill_every_bank(env, monitor)
        traffic.start()
        before = len(monitor.shutdowns)
        await commit_settings(env, MIN_AWAKE=FLOOR)
        await monitor.wait_until(lambda: monitor.awake_count() == FLOOR and not monitor.draining, 200_000,
                                 f"round {number}: banks down to {FLOOR}")
        shutdowns += len(monitor.shutdowns) - before
        env.log.info("round %d: %d banks shut down by cycle %d, awake 0x%x", number,
                     len(monitor.shutdowns) - before, env.cycle(), monitor.awake)

        # Wake them again under traffic
        before = len(monitor.wakes)
        await commit_settings(env, MIN_AWAKE=banks)
        await monitor.wait_until(lambda: monitor.awake == every and not monitor.waking, 20_000,
                                 f"round {number}: all {banks} banks awake again")
        wakes += len(monitor.wakes) - before
        traffic.stop()
        env.log.info("round %d: %d banks woken by cycle %d", number, len(monitor.wakes) - before, env.cycle())

    await env.drain(limit=100_000)

    # The scrubber ran and found nothing
    passes = await register(env, "SCRUB_PASSES") - passes_start
    corrected = await register(env, "LINK_CORRECTED")
    uncorrectable = await register(env, "LINK_UNCORRECTABLE")
    capture = await register(env, "LINK_CAPTURE")
    irq = await register(env, "IRQ_STATUS")
    env.log.info("%d rounds: %d shutdowns, %d wakes, %d scrubber passes, LINK_CORRECTED %d, LINK_UNCORRECTABLE %d, "
                 "LINK_CAPTURE 0x%x, IRQ_STATUS 0x%x, %d frames of light traffic", ROUNDS, shutdowns, wakes, passes,
                 corrected, uncorrectable, capture, irq, traffic.sent)
    assert shutdowns >= ROUNDS * (banks - FLOOR), f"only {shutdowns} shutdowns in {ROUNDS} rounds"
    assert wakes >= ROUNDS * (banks - FLOOR), f"only {wakes} wakes in {ROUNDS} rounds"
    assert passes > 0, "no scrubber pass completed"
    assert corrected == 0 and uncorrectable == 0, f"link errors counted: {corrected} corrected, {uncorrectable} not"
    assert not capture >> 31, f"a link error was captured (LINK_CAPTURE 0x{capture:08x})"
    assert not irq & ERROR_MASK, f"error interrupts set (IRQ_STATUS 0x{irq:x})"


@cocotb.test()
async def scrub_through_power_changes(dut):
    await scrub_through_shutdown_and_wake(dut)


@pytest.mark.parametrize("which", ["small"])
@pytest.mark.parametrize("seed", [1, 2])
def test_top_scrub_power(which, seed):
    run_top(which, __file__, "scrub_through_power_changes", seed=seed)
