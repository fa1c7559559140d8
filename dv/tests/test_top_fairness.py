# Best-effort share of the shared pool with N congested queues

import sys
from pathlib import Path

import cocotb
import pytest

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

from model import queue_of  # noqa: E402
from model.geometry import CELL_BYTES  # noqa: E402
from sim import default_seed  # noqa: E402
from tb.admission import apply_settings, register, settings_with  # noqa: E402
from tb.bench import run_top  # noqa: E402
from tb.env import TopEnv  # noqa: E402
from tb.traffic import GREEN, YELLOW  # noqa: E402

# A smaller pool than the reset one keeps the filling short
SHARED_SIZE = 2048
QUEUE_COUNTS = (1, 2, 4, 8)
# Reset alphas: green 1, yellow 1/4
ALPHAS = {GREEN: 1.0, YELLOW: 0.25}
MEASURE_CYCLES = 5000
SETTLE_CYCLES = 1500
TOLERANCE = 0.02
EGRESS_READY = 0.1
CLASS_ID = 0


class Feeder:
    """Keeps every ingress port sending one-cell frames, in turn, to each congested queue."""

    def __init__(self, env, queues, color):
        self.env = env
        self.queues = queues
        self.color = color
        self.running = True
        cocotb.start_soon(self._run())

    async def _run(self):
        env = self.env
        number = 0
        while self.running:
            for src in range(env.geometry.num_ports):
                if env.sources[src].count() < 2:
                    port, class_id = self.queues[number % len(self.queues)]
                    env.send(env.forwarding.unicast(src, port, CELL_BYTES, class_id=class_id, color=self.color))
                    number += 1
            await env.cycles(8)


def congested_queues(env, count):
    # Spread the queues over the ports first, then over classes
    ports = env.geometry.num_ports
    return [(number % ports, CLASS_ID + number // ports) for number in range(count)]


async def measure_share(dut, color, count):
    env = TopEnv(dut, watchdog=3_000_000)
    await env.start()

    # Start the case from a core reset, with the smaller pool committed again
    alpha = ALPHAS[color]
    await env.core_reset()
    await apply_settings(env, settings_with(env, shared_size=SHARED_SIZE))
    target = alpha * SHARED_SIZE / (1 + count * alpha)
    queues = congested_queues(env, count)
    egress = sorted({port for port, _ in queues})
    env.log.info("%d congested queues, alpha %.2f: target %.1f cells each", count, alpha, target)
    env.scheduler.enabled = True
    env.set_backpressure(EGRESS_READY, egress)
    feeder = Feeder(env, queues, color)

    # Let the queues fill and settle, then average DEPTH over the window
    fill = int(count * target) + SETTLE_CYCLES
    await env.cycles(fill)
    sums = [0] * count
    samples = [0] * count
    end = env.cycle() + MEASURE_CYCLES
    while env.cycle() < end:
        for index, (port, class_id) in enumerate(queues):
            sums[index] += await register(env, "DEPTH", queue_of(port, class_id))
            samples[index] += 1
    averages = [total / number for total, number in zip(sums, samples)]
    errors = [(average - target) / target for average in averages]
    env.log.info("  averages %s over %s samples, errors %s", [round(a, 1) for a in averages], samples,
                 [f"{100 * e:+.2f}%" for e in errors])

    feeder.running = False
    env.set_backpressure(1.0, egress)
    await env.wait_for(env.sources_idle, 20_000, "feeders stopped")

    worst = max(abs(error) for error in errors)
    env.log.info("best-effort share: worst error %.2f%% with %d queues at alpha %.2f (limit %.0f%%)", 100 * worst,
                 count, alpha, 100 * TOLERANCE)
    assert worst <= TOLERANCE, (f"queues outside {100 * TOLERANCE:.0f}% of their share {target:.1f}: "
                                f"{[round(a, 1) for a in averages]}")


# Make one cocotb test per case, so the cases can run in parallel
CASES = [(color, count) for color in ALPHAS for count in QUEUE_COUNTS]
COLOR_NAMES = {GREEN: "green", YELLOW: "yellow"}


def case_name(color, count):
    return f"best_effort_share_{COLOR_NAMES[color]}_{count}"


def share_test(color, count):
    async def case(dut):
        await measure_share(dut, color, count)

    return cocotb.test(name=case_name(color, count))(case)


for _color, _count in CASES:
    globals()[case_name(_color, _count)] = share_test(_color, _count)


# Every case keeps the seed that the cases had when they ran in one simulation
@pytest.mark.parametrize("color, count", CASES, ids=[f"{COLOR_NAMES[c]}-{n}" for c, n in CASES])
@pytest.mark.parametrize("which", ["large"])
def test_top_best_effort_share(which, color, count):
    seed = default_seed(Path(__file__).stem, "best_effort_share")
    run_top(which, __file__, case_name(color, count), seed=seed)
