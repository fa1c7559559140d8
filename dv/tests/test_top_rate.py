# Line-rate throughput, memory accesses per cell and scheduled first-beat latency

import sys
from pathlib import Path

import cocotb
import pytest

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

from model.geometry import cells_of  # noqa: E402
from tb.bench import run_top  # noqa: E402
from tb.env import TopEnv  # noqa: E402
from tb.rate import (  # noqa: E402
    LINK_PER_CELL_LIMIT, access_counts, delivered_cells, log_links, rate_target, window_rates)
from tb.scheduler import Gates, line_cycles  # noqa: E402

FIRST_BEAT_LIMIT = 20
WARMUP_FRAMES = 40
MEASURED_FRAMES = 160


async def line_rate_run(dut, length):
    env = TopEnv(dut, watchdog=400_000)
    await env.start()
    ports = env.geometry.num_ports
    forwarding = env.forwarding
    scheduler = env.scheduler
    scheduler.enabled = True
    scheduler.pace = True

    # Every port at line rate, each to its own egress port, egress ready held high
    shift = ports // 2 + 1
    offered = ports * cells_of(length) / line_cycles(length)
    env.log.info("line rate, %d-byte frames on %d ports: offered %.3f cells per cycle each way", length, ports, offered)

    def make_frame(port, number):
        return forwarding.frame(port, 1 << ((port + shift) % ports), length, class_id=number % 6)

    start = env.counters()
    lost = await env.line_rate(make_frame, WARMUP_FRAMES)
    window_start = env.counters()
    lost += await env.line_rate(make_frame, MEASURED_FRAMES)
    window_end = env.counters()
    await env.drain(limit=50_000)
    end = env.counters()

    # Rates over the measured window, which can cut one frame per port at each end, scaled per port on the
    # small build
    target = rate_target(length, ports)
    cycles, write_rate, read_rate = window_rates(window_start, window_end)
    tolerance = ports * cells_of(length) / cycles
    env.log.info("measured over %d cycles: %.3f data writes and %.3f data reads per cycle (target %.3f, "
                 "window tolerance %.3f)", cycles, write_rate, read_rate, target, tolerance)

    # Accesses per cell over the whole run
    delivered = delivered_cells(env)
    writes, reads, links, budget = access_counts(env, start, end)
    cells = sum(delivered)
    env.log.info("data writes %d for %d stored cells, data reads per port %s for cells sent %s", writes, cells,
                 reads, delivered)
    log_links(env, links, budget, cells)

    assert lost == 0, f"{lost} frames lost to MAC FIFO overflow"
    assert writes == cells, f"{writes} data writes for {cells} stored cells"
    assert reads == delivered, f"data reads per port {reads}, cells sent {delivered}"
    assert budget <= LINK_PER_CELL_LIMIT * cells, f"{budget / cells:.3f} link accesses per delivered cell"
    assert min(write_rate, read_rate) >= target - tolerance, \
        f"cell rate {write_rate:.3f} in, {read_rate:.3f} out, target {target:.3f}"


@cocotb.test()
async def line_rate_64(dut):
    await line_rate_run(dut, 64)


@cocotb.test()
async def line_rate_65(dut):
    await line_rate_run(dut, 65)


@cocotb.test()
async def first_beat_latency(dut):
    env = TopEnv(dut, watchdog=300_000)
    await env.start()
    ports = env.geometry.num_ports
    rng = env.rng
    forwarding = env.forwarding
    scheduler = env.scheduler
    scheduler.idle_only = True

    latencies = []
    grants = []
    scheduler.listeners.append(grants.append)
    env.tx_listeners.append(lambda delivery: delivery.grant.idle and delivery.copy.class_id >= 6
                            and latencies.append((delivery.first_cycle - delivery.grant.cycle, delivery)))

    for round_number in range(4):
        # Fill the scheduled queue of every port with the gates closed
        background = round_number >= 2
        env.log.info("round %d: scheduled frames on every port, background traffic %s", round_number, background)
        scheduler.enabled = False
        for port in range(ports):
            for _ in range(3):
                src = rng.randrange(ports)
                env.send(forwarding.frame(src, 1 << port, rng.choice([64, 65, 200, 1500, 4000]),
                                          class_id=7, cut_through=rng.random() < 0.3))
        await env.wait_for(env.sources_idle, 50_000, "scheduled frames sent")
        await env.cycles(300)

        # Open the class 7 gate on every port in one cycle, best effort behind it
        opening = env.cycle() + 5
        scheduler.gates = Gates({7: [(opening, opening + 100_000)]}, always=range(6) if background else ())
        if background:
            for port in range(ports):
                env.send(forwarding.frame(rng.randrange(ports), forwarding.random_map(0.3), rng.randint(64, 1500),
                                          class_id=rng.randrange(6)))
        grants.clear()
        scheduler.enabled = True
        await env.drain(limit=100_000)
        first = sorted(grant.cycle for grant in grants if grant.class_id == 7)[:ports]
        env.log.info("gate opened at cycle %d, first grants at %s", opening, first)
        assert first == list(range(opening, opening + ports)), f"grants after the gate opened: {first}"

    worst = max(latency for latency, _ in latencies)
    env.log.info("%d scheduled grants at idle ports, first-beat latency worst %d, mean %.1f cycles (limit %d)",
                 len(latencies), worst, sum(latency for latency, _ in latencies) / len(latencies), FIRST_BEAT_LIMIT)
    late = [(latency, d.copy.port, d.grant.cycle) for latency, d in latencies if latency > FIRST_BEAT_LIMIT]
    assert not late, f"first beat later than {FIRST_BEAT_LIMIT} cycles: {late}"


@pytest.mark.parametrize("which", ["small", "large"])
def test_top_line_rate_64(which):
    run_top(which, __file__, "line_rate_64")


@pytest.mark.parametrize("which", ["large"])
def test_top_line_rate_65(which):
    run_top(which, __file__, "line_rate_65")


@pytest.mark.parametrize("which", ["small", "large"])
def test_top_first_beat_latency(which):
    run_top(which, __file__, "first_beat_latency")
