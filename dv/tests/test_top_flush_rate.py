# Flush progress under full enqueue and grant traffic

import sys
from pathlib import Path

import cocotb
import pytest

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

from model import queue_of  # noqa: E402
from model.geometry import CELL_BYTES  # noqa: E402
from model.mmu import FLUSH_EFFECT_CYCLES  # noqa: E402
from tb.admission import hold_ports  # noqa: E402
from tb.bench import run_top  # noqa: E402
from tb.flush import check_flushed, fill_queue, flush_timed, hold_queues, quiet_totals  # noqa: E402
from tb.review_env import ReviewEnv  # noqa: E402

FLUSHED_PORT = 0
FLUSHED_CLASS = 3
SIZES = (64, 160)
SETTLE_CYCLES = 1_500
LATER_SHARE = 0.1
IRQ_DELAY = 4
LENGTHS = (64, 65, 128, 200)
OTHER_CLASSES = (0, 1, 2, 4, 5)
STORM_LEAD = 20


def flush_bound(copies):
    # Budget of the specification from the cycle the flush takes effect
    return 4 * copies + 32


@cocotb.test()
async def flush_rate_under_traffic(dut):
    env = ReviewEnv(dut, watchdog=600_000)
    await env.start()
    ports = env.geometry.num_ports
    queue = queue_of(FLUSHED_PORT, FLUSHED_CLASS)
    env.scheduler.enabled = True
    env.scheduler.max_outstanding = 2
    hold_queues(env, [queue])
    results = []
    removed_total = 0

    def make_frame(port, number):
        rng = env.rng
        if rng.random() < LATER_SHARE:
            # Later copies for the flushed queue, which the flush must leave unless they are in before it
            return env.forwarding.unicast(port, FLUSHED_PORT, CELL_BYTES, class_id=FLUSHED_CLASS)
        return env.forwarding.unicast(port, rng.randrange(ports), rng.choice(LENGTHS),
                                      class_id=rng.choice(OTHER_CLASSES))

    cases = [(size, False) for size in SIZES] + [(size, True) for size in SIZES]
    for size, storm in cases:
        # The held queue first, then line-rate traffic on every ingress port with every egress port granted. In the
        # storm case every port also starts with a backlog of short frames, so grants come as fast as the ports
        # can take them when the flush is written.
        await fill_queue(env, queue, list(range(1, ports)), size)
        if storm:
            hold_ports(env, range(ports))
            for number in range(size * ports):
                env.send(env.forwarding.unicast(number % ports, number * 5 % ports, env.rng.randint(1, CELL_BYTES),
                                                class_id=OTHER_CLASSES[number % len(OTHER_CLASSES)]))
            await env.wait_for(env.sources_idle, 40_000, "backlog queued")
            await env.cycles(200)
            hold_ports(env, [])
        start = env.cycle()
        task = cocotb.start_soon(env.line_rate(make_frame, None, until=start + SETTLE_CYCLES + 8 * size + 2_000))
        await env.cycles(STORM_LEAD if storm else SETTLE_CYCLES)
        grants_before = env.scheduler.grant_count
        status, cycles = await flush_timed(env, queue)
        grants = env.scheduler.grant_count - grants_before
        lost = await task
        removed = status["removed"]
        removed_total += removed

        # The interrupt rises within 4 cycles of the end, and the flush takes effect within 16 of the write
        bound = flush_bound(removed)
        allowed = bound + FLUSH_EFFECT_CYCLES + IRQ_DELAY
        per_copy = cycles / removed if removed else float("inf")
        label = "with a grant backlog on every port" if storm else "under traffic"
        env.log.info("flush of %d copies (%d queued before it) %s: FLUSH_DONE %d cycles after the write, %.2f "
                     "cycles per copy, bound %d from the effect (%d from the write), %d grants meanwhile, %d frames "
                     "lost at the MACs", removed, size, label, cycles, per_copy, bound, allowed, grants, lost)
        results.append((size, removed, cycles, per_copy, allowed))
        if removed < size:
            env.fail(f"flush removed {removed} copies, fewer than the {size} queued before it")
        if lost:
            env.fail(f"{lost} frames lost at the MACs, so the traffic was not taken as offered")

        # Release the held queue and let everything drain
        hold_queues(env, [])
        await quiet_totals(env)
        hold_queues(env, [queue])

    await check_flushed(env, {queue: removed_total})
    for size, removed, cycles, per_copy, allowed in results:
        env.log.info("%d queued, %d removed: %d cycles, %.2f per copy, allowed %d", size, removed, cycles, per_copy,
                     allowed)
    late = [(removed, cycles, allowed) for _, removed, cycles, _, allowed in results if cycles > allowed]
    if late:
        env.fail("flushes over the bound (copies, cycles, allowed): " + ", ".join(str(item) for item in late))


@pytest.mark.parametrize("which", ["small"])
def test_top_flush_rate(which):
    run_top(which, __file__, "flush_rate_under_traffic")
