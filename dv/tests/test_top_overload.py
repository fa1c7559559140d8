# Scheduled streams under four-to-one best-effort overload

import sys
from pathlib import Path

import cocotb
import pytest

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

from model import Verdict, queue_of  # noqa: E402
from tb.admission import apply_settings, check_idle_accounts, settings_with  # noqa: E402
from tb.bench import run_top  # noqa: E402
from tb.env import TopEnv  # noqa: E402
from tb.scheduler import Gates  # noqa: E402

RUN_CYCLES = 20_000
FIRST_BEAT_LIMIT = 20
SCHEDULED = 7
BEST_EFFORT = range(6)
RESERVED = 192
# A smaller pool than the reset one, so that the best-effort queues reach their thresholds early in the run
SHARED_SIZE = 2048
INGRESS_LIMIT = 160
GATE_PERIOD = 1000
GATE_OPEN = 300
SCHEDULED_EVERY = 4


@cocotb.test()
async def scheduled_under_overload(dut):
    env = TopEnv(dut, watchdog=2_000_000)
    await env.start()
    ports = env.geometry.num_ports
    rng = env.rng
    forwarding = env.forwarding
    hot = list(range(max(1, ports // 4)))

    # Reservations for every scheduled queue, and ingress limits that best effort reaches on every port
    reservations = {queue_of(port, SCHEDULED): RESERVED for port in range(ports)}
    limits = {port: INGRESS_LIMIT for port in range(ports)}
    await apply_settings(env, settings_with(env, shared_size=SHARED_SIZE, reservations=reservations,
                                            ingress_limit=limits))

    # The scheduled gate opens on every port in the same cycle, best effort is always open
    scheduler = env.scheduler
    start = env.cycle() + 50
    windows = [(start + period, start + period + GATE_OPEN) for period in range(0, 2 * RUN_CYCLES, GATE_PERIOD)]
    scheduler.gates = Gates({SCHEDULED: windows}, always=BEST_EFFORT)
    scheduler.pace = True
    scheduler.idle_only = True
    scheduler.enabled = True

    latencies = []
    env.tx_listeners.append(lambda d: d.grant.idle and d.copy.class_id == SCHEDULED
                            and latencies.append(d.first_cycle - d.grant.cycle))
    scheduled = []

    def make_frame(port, number):
        if number % SCHEDULED_EVERY == 0:
            spec = forwarding.unicast(port, rng.randrange(ports), rng.randint(64, 256), class_id=SCHEDULED)
            scheduled.append(spec)
            return spec
        return forwarding.unicast(port, rng.choice(hot), rng.randint(64, 1518), class_id=rng.choice(BEST_EFFORT))

    # Every port at line rate for the run, best effort onto a quarter of the ports
    env.log.info("overload: %d ports at line rate for %d cycles, best effort onto ports %s (%.1f to 1), "
                 "scheduled class %d with %d reserved cells a queue, shared pool %d", ports, RUN_CYCLES, hot,
                 ports / len(hot), SCHEDULED, RESERVED, SHARED_SIZE)
    lost = await env.line_rate(make_frame, frames=None, until=start + RUN_CYCLES)
    env.log.info("sources done at cycle %d, %d frames lost to MAC FIFO overflow", env.cycle(), lost)

    # Drain without line-rate pacing, with the gates open
    scheduler.pace = False
    scheduler.idle_only = False
    scheduler.gates = Gates(always=range(8))
    await env.drain(limit=200_000)
    await check_idle_accounts(env)

    streams = {spec.stream: spec for spec in scheduled}
    sent = {d.copy.frame.user.stream for d in env.model.deliveries if d.copy.frame.user.stream in streams}
    refused_scheduled = [copy for copy in env.model.refused if copy.class_id == SCHEDULED]
    open_scheduled = [d for d in env.model.deliveries
                      if d.copy.class_id == SCHEDULED and d.copy.verdict is not Verdict.ADMIT]
    loss = len(streams) - len(sent)
    stats = env.model.stats
    env.log.info("scheduled frames: %d sent, %d delivered, loss %d; model: %d refused, %d with an open decision",
                 len(streams), len(sent), loss, len(refused_scheduled), len(open_scheduled))
    env.log.info("best effort: %d copies refused for sure (%d for the ingress limit), %d refused with an open "
                 "decision, %d delivered", stats.get("copies_refused", 0) - len(refused_scheduled),
                 stats.get("refused_ingress_limit", 0), stats.get("copies_refused_either", 0),
                 stats.get("delivered", 0) - len(sent))
    worst = max(latencies, default=None)
    env.log.info("scheduled first beat: worst %s cycles over %d grants at idle ports (limit %d)", worst,
                 len(latencies), FIRST_BEAT_LIMIT)

    assert lost == 0, f"{lost} frames lost to MAC FIFO overflow"
    assert loss == 0 and not refused_scheduled, f"{loss} scheduled frames within their reservation lost"
    assert not open_scheduled, f"{len(open_scheduled)} scheduled copies came near their reservation"
    assert stats.get("copies_refused_either", 0) + stats.get("copies_refused", 0) > 0, "best effort never refused"
    assert latencies and worst <= FIRST_BEAT_LIMIT, f"scheduled first beat {worst} cycles after its grant"


@pytest.mark.parametrize("which", ["large"])
def test_top_scheduled_under_overload(which):
    run_top(which, __file__, "scheduled_under_overload")
