# First beat of scheduled cut-through copies

import sys
from pathlib import Path

import cocotb
import pytest

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

from tb.bench import run_top  # noqa: E402
from tb.env import TopEnv  # noqa: E402
from tb.scheduler import Gates  # noqa: E402
from tb.traffic import GREEN, RED  # noqa: E402

FIRST_BEAT_LIMIT = 20
SCHEDULED = 6


def watch_latency(env):
    """Collect the first-beat latency of every scheduled copy granted at an idle port."""
    latencies = []

    def sent(delivery):
        if delivery.grant.idle and delivery.copy.class_id == SCHEDULED:
            latency = delivery.first_cycle - delivery.grant.cycle
            latencies.append((latency, delivery.copy.port, delivery.grant.cycle))
            env.log.info("port %d: scheduled copy of %d bytes granted at cycle %d, first beat %d cycles later",
                         delivery.copy.port, delivery.length, delivery.grant.cycle, latency)

    env.tx_listeners.append(sent)
    return latencies


def check_latency(env, latencies, label):
    if not latencies:
        env.fail(f"{label}: no scheduled copy was granted at an idle port")
    worst = max(latency for latency, _, _ in latencies)
    env.log.info("%s: %d scheduled grants at idle ports, first beat worst %d cycles (limit %d)", label,
                 len(latencies), worst, FIRST_BEAT_LIMIT)
    late = [entry for entry in latencies if entry[0] > FIRST_BEAT_LIMIT]
    if late:
        env.fail(f"{label}: first beat later than {FIRST_BEAT_LIMIT} cycles (latency, port, grant cycle): {late}")


@cocotb.test()
async def slow_writer(dut):
    env = TopEnv(dut, watchdog=200_000)
    await env.start()
    ports = env.geometry.num_ports
    source = ports - 1
    destination = ports - 2
    latencies = watch_latency(env)

    # Hold the request on the destination so the copy is granted as soon as it shows
    scheduler = env.scheduler
    scheduler.idle_only = True
    scheduler.enabled = True

    # Send one slow cut-through frame at a time, at several ingress rates
    for share in (0.1, 0.25, 0.4, 0.6):
        env.log.info("cut-through frame of 1239 bytes from port %d to port %d, beats offered in %d%% of cycles",
                     source, destination, round(share * 100))
        env.set_ingress_gaps(share, ports=[source])
        env.send(env.forwarding.unicast(source, destination, 1239, class_id=SCHEDULED, cut_through=True))
        await env.drain(limit=60_000)
    check_latency(env, latencies, "slow writer")


@cocotb.test()
async def multicast_under_burst(dut):
    env = TopEnv(dut, watchdog=300_000)
    await env.start()
    ports = env.geometry.num_ports
    rng = env.rng
    forwarding = env.forwarding
    source = 8
    destinations = [port for port in range(ports) if port not in (source, 0)][:10]
    port_map = sum(1 << port for port in destinations)
    latencies = watch_latency(env)

    # Grant only the scheduled class, on idle ports, while the burst fills the write path
    scheduler = env.scheduler
    scheduler.idle_only = True
    scheduler.gates = Gates(always=(SCHEDULED,))
    scheduler.enabled = True

    for round_number in range(6):
        env.log.info("round %d: broadcast burst of green and red frames from the other ports, then 127-byte cut-through frames from "
                     "port %d to ports %s", round_number, source, destinations)
        for _ in range(6):
            for port in range(ports):
                if port != source:
                    env.send(forwarding.frame(port, (1 << ports) - 1, rng.randint(64, 600),
                                              class_id=rng.randrange(4), color=rng.choice((GREEN, RED))))
        await env.cycles(rng.randint(10, 60))
        for _ in range(3):
            env.send(forwarding.frame(source, port_map, 127, class_id=SCHEDULED, cut_through=True))
            await env.cycles(rng.randint(0, 40))
        await env.wait_for(env.sources_idle, 30_000, "burst sent")
        await env.cycles(400)

    # Open every gate to drain the burst
    scheduler.gates = Gates(always=range(8))
    await env.drain(limit=100_000)
    check_latency(env, latencies, "multicast under a burst")


@pytest.mark.parametrize("which", ["small"])
def test_top_cut_first_beat_slow_writer(which):
    run_top(which, __file__, "slow_writer")


@pytest.mark.parametrize("which", ["large"])
def test_top_cut_first_beat_burst(which):
    run_top(which, __file__, "multicast_under_burst")
