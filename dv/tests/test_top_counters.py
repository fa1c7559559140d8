# Per-queue and per-port counters under a broadcast storm, clears, and reads racing updates

import sys
from pathlib import Path

import cocotb
import pytest

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

from model import ClassProfile, queue_of  # noqa: E402
from model.counters import PORT_COUNTERS, QUEUE_COUNTERS, VISIBLE_CYCLES, CounterModel  # noqa: E402
from model.geometry import CELL_BYTES, NUM_CLASSES  # noqa: E402
from tb.admission import apply_settings, check_accounts, hold_ports, registers, settings_with  # noqa: E402
from tb.bench import run_top  # noqa: E402
from tb.counters import check_counters, clear_counters  # noqa: E402
from tb.env import TopEnv  # noqa: E402
from tb.scheduler import Gates  # noqa: E402
from tb.traffic import GREEN, RED, YELLOW  # noqa: E402

SCHEDULED = 7
NO_OVERFLOW = 6
ERROR_CLASS = 2
RED_CLASS = 3
STORM_ROUNDS = 40
SCHEDULED_RESERVATION = 64
SHORT_LENGTH = 1000
THRESHOLD_RESERVATION = 4
LIMIT_CLASS = 5
INGRESS_LIMIT = 8
RACING_READS = 120
RACING_COUNTERS = ("DROP_CELLS", "DROP_RED", "ADMIT_CELLS")
GREEN_EVERY = 16


async def send_all(env, specs, limit=60_000):
    for spec in specs:
        env.send(spec)
    await env.wait_for(env.sources_idle, limit, f"{len(specs)} frames sent")


def error_frames(env):
    """One frame of each ingress error and one with no destination per port, all on ERROR_CLASS, and an aborted
    cut-through frame."""
    forwarding = env.forwarding
    ports = env.geometry.num_ports
    specs = []
    for src in range(ports):
        dst = (src + 1) % ports
        # A hole in a full beat of the third cell, so that the frame is bad after two admitted cells
        gap = forwarding.unicast(src, dst, 300, class_id=ERROR_CLASS)
        gap.keep = [1] * len(gap.data)
        gap.keep[2 * CELL_BYTES + 3] = 0
        error = forwarding.unicast(src, dst, 200, class_id=ERROR_CLASS)
        error.error = True
        specs += [gap, error, forwarding.frame(src, 0, 100, class_id=ERROR_CLASS)]
    specs.append(forwarding.unicast(2, 3, SHORT_LENGTH + 100, class_id=ERROR_CLASS))
    aborted = forwarding.frame(1, 1 << 4 | 1 << 5, 10 * CELL_BYTES, class_id=ERROR_CLASS, cut_through=True)
    aborted.error = True
    specs.append(aborted)
    return specs


@cocotb.test()
async def storm_counters(dut):
    env = TopEnv(dut, watchdog=600_000)
    await env.start()
    counters = CounterModel(env.model)
    geometry = env.geometry
    ports = geometry.num_ports
    rng = env.rng
    forwarding = env.forwarding
    everyone = (1 << ports) - 1
    scheduler = env.scheduler

    # Reservations for the scheduled class on every port, and one port with a short maximum length
    reservations = {queue_of(port, SCHEDULED): SCHEDULED_RESERVATION for port in range(ports)}
    settings = settings_with(env, shared_size=geometry.num_pages - 512 - SCHEDULED_RESERVATION * ports,
                             reservations=reservations)
    settings.max_length[2] = SHORT_LENGTH
    await registers(env).write("PORT", 0x00040000 | SHORT_LENGTH, 2)
    await apply_settings(env, settings)

    # Best-effort queues held by their gates, so each peak is the depth the storm leaves
    best_effort = [queue_of(port, class_id) for port in range(ports) for class_id in range(6)]
    counters.hold(best_effort)
    scheduler.gates = Gates(always=(NO_OVERFLOW, SCHEDULED))
    scheduler.enabled = True

    # Broadcast storm of one-cell frames with scheduled frames and red broadcasts alongside
    env.log.info("broadcast storm: %d rounds of one-cell frames on %d ports, scheduled and red frames alongside",
                 STORM_ROUNDS, ports)
    scheduled = []
    for round_number in range(STORM_ROUNDS):
        for src in range(ports):
            env.send(forwarding.frame(src, everyone, rng.randint(1, CELL_BYTES), class_id=rng.choice((0, 1, 4)),
                                      color=rng.choice((0, YELLOW))))
        if round_number % 2 == 0:
            src = round_number // 2 % ports
            spec = forwarding.unicast(src, (src + 3) % ports, rng.randint(65, 4 * CELL_BYTES), class_id=SCHEDULED)
            scheduled.append(spec)
            env.send(spec)
        if round_number % 10 == 5:
            env.send(forwarding.frame(round_number % ports, everyone, rng.randint(65, 128), class_id=RED_CLASS,
                                      color=rng.choice((RED, 3))))
    await env.wait_for(env.sources_idle, 60_000, "storm sent")
    env.log.info("storm taken by cycle %d: %s", env.cycle(), env.model.stats)

    # Ingress errors, frames with no destination and an aborted cut-through frame
    env.log.info("ingress errors, empty port maps and an aborted cut-through frame")
    await send_all(env, error_frames(env))
    await env.cycles(200)

    # Release the best-effort queues and drain
    scheduler.gates = Gates(always=range(NUM_CLASSES))
    await env.drain(limit=150_000)
    streams = {spec.stream for spec in scheduled}
    sent = [delivery for delivery in env.model.deliveries if delivery.copy.frame.user.stream in streams]
    env.log.info("scheduled frames: %d of %d sent; refusals %s", len(sent), len(scheduled),
                 {key: value for key, value in env.model.stats.items() if key.startswith("refused")})
    assert len(sent) == len(scheduled), "scheduled frames lost in the storm"

    # Threshold refusals of a scheduled class without overflow, and ingress-limit refusals, on held ports
    threshold_port, threshold_src = 2, 3
    limit_port, limit_src = 5, 4
    threshold_queue = queue_of(threshold_port, NO_OVERFLOW)
    limit_queue = queue_of(limit_port, LIMIT_CLASS)
    profiles = {NO_OVERFLOW: ClassProfile(scheduled=True, overflow=False)}
    settings = settings_with(env, reservations={threshold_queue: THRESHOLD_RESERVATION}, profiles=profiles,
                             ingress_limit={limit_src: INGRESS_LIMIT})
    settings.shared_size -= THRESHOLD_RESERVATION
    await apply_settings(env, settings)
    hold_ports(env, [threshold_port, limit_port])
    counters.hold(best_effort + [threshold_queue, limit_queue])
    env.log.info("threshold refusals on queue %d (reservation %d, no overflow) and ingress-limit refusals on queue "
                 "%d (limit %d cells)", threshold_queue, THRESHOLD_RESERVATION, limit_queue, INGRESS_LIMIT)

    # Frames one at a time, so that no decision waits on the charges of the one before
    for _ in range(3):
        await send_all(env, [forwarding.unicast(threshold_src, threshold_port, 3 * CELL_BYTES, class_id=NO_OVERFLOW)])
        await env.cycles(64)
    for _ in range(4):
        await send_all(env, [forwarding.unicast(limit_src, limit_port, 3 * CELL_BYTES - 7, class_id=LIMIT_CLASS)])
        await env.cycles(64)
    await env.cycles(200)
    await check_accounts(env, queues=[threshold_queue, limit_queue])

    # Peak clear while a queue is held: the peak restarts from the depth that stays
    layer = registers(env)
    held_depth = env.model.depth(limit_queue)
    await layer.write("PEAK_DEPTH", 0, limit_queue)
    await env.cycles(VISIBLE_CYCLES)
    peak = await layer.read_counter("PEAK_DEPTH", limit_queue)
    env.log.info("PEAK_DEPTH of queue %d after a clear with %s cells held: %d", limit_queue, held_depth.low, peak)
    assert held_depth.low == held_depth.high == peak, f"PEAK_DEPTH {peak} after a clear at depth {held_depth}"
    hold_ports(env, [])
    await env.drain(limit=60_000)

    # Every counter against the model
    read, queues, _ = await check_counters(env, counters, "after the storm and the held refusals",
                                           peaks={limit_queue: peak})
    totals = {name: sum(values[name] for values in read["queues"]) for name in QUEUE_COUNTERS}
    for name in ("ADMIT_FRAMES", "ADMIT_CELLS", "DROP_CELLS", "DROP_THRESHOLD", "DROP_INGRESS_LIMIT", "DROP_BACKLOG",
                 "DROP_RED", "PEAK_DEPTH"):
        assert totals[name] > 0, f"no queue counted {name}"
    for name in ("DROP_COPY_POOL", "FLUSHED"):
        assert totals[name] == 0, f"{name} counted {totals[name]} with no copy-pool drop or flush"
    for name in ("RX_TKEEP_GAP", "RX_ERROR_BIT", "RX_NO_DESTINATION", "TX_ABORTED"):
        assert any(values[name] for values in read["ports"]), f"no port counted {name}"
    assert read["ports"][2]["RX_OVER_LENGTH"] == 1, "over-length frame not counted on port 2"
    assert queues[threshold_queue].counters["DROP_THRESHOLD"].low == 2
    assert queues[limit_queue].counters["DROP_INGRESS_LIMIT"].low == 2

    # Clear everything with low-word writes, peak depths included, and read every low word back
    await clear_counters(env, counters)
    left = []
    for queue in range(geometry.num_queues):
        for name in QUEUE_COUNTERS:
            response = await layer.read(name, queue)
            if response.error or response.data:
                left.append(f"{name}[{queue}] {response}")
    for port in range(ports):
        for name in PORT_COUNTERS:
            response = await layer.read(name, port)
            if response.error or response.data:
                left.append(f"{name}[{port}] {response}")
    env.log.info("after the clear: %d counters not zero", len(left))
    assert not left, "counters left after the clear: " + "; ".join(left[:12])


@cocotb.test()
async def read_racing_updates(dut):
    env = TopEnv(dut, watchdog=400_000)
    await env.start()
    counters = CounterModel(env.model)
    forwarding = env.forwarding
    layer = registers(env)
    env.scheduler.enabled = True
    queue = queue_of(0, 0)
    sources = (1, 2)

    # One-byte frames take one beat and one cell, so the queue sees a decision in nearly every cycle. Most are red
    # and refused, so that the few green ones leave as fast as they come.
    env.log.info("one-byte frames from ports %s to queue %d, one green in %d, while its counters are read", sources,
                 queue, GREEN_EVERY)
    running = True

    async def feed(src):
        number = 0
        while running:
            if env.sources[src].queue_occupancy_bytes < 64:
                for _ in range(32):
                    color = GREEN if number % GREEN_EVERY == 0 else RED
                    env.send(forwarding.unicast(src, 0, 1, class_id=0, color=color))
                    number += 1
            await env.cycles(16)

    feeders = [cocotb.start_soon(feed(src)) for src in sources]
    await env.cycles(200)

    # Each 48-bit value must be one the counter held: in step with the model and never going back. With one-cell
    # frames DROP_CELLS and DROP_RED both count the refused copies.
    previous = {name: 0 for name in RACING_COUNTERS}
    changed = 0
    for number in range(RACING_READS):
        name = RACING_COUNTERS[number % len(RACING_COUNTERS)]
        first = env.cycle()
        value = await layer.read_counter(name, queue)
        last = env.cycle()
        low, high = counters.bounds(queue, "ADMIT_CELLS" if name == "ADMIT_CELLS" else "refused copies", first, last)
        if not low <= value <= high:
            env.fail(f"read {number}: {name} reads {value} between cycles {first} and {last}, model {low} to {high}")
        if value < previous[name]:
            env.fail(f"read {number}: {name} went back from {previous[name]} to {value}")
        changed += value != previous[name]
        previous[name] = value
        if number % 20 == 0:
            env.log.info("read %d at cycle %d: %s = %d, model %d to %d", number, first, name, value, low, high)
    env.log.info("%d reads, %d of them saw a new value", RACING_READS, changed)
    assert changed > RACING_READS // 2, "the counters did not move between most reads"

    running = False
    for feeder in feeders:
        await feeder
    await env.drain(limit=100_000)

    # The storm test compares every queue, so only the raced queue and the ports are read here
    await check_counters(env, counters, "after the racing reads", queues=[queue])


@pytest.mark.parametrize("which", ["small"])
def test_top_storm_counters(which):
    run_top(which, __file__, "storm_counters")


@pytest.mark.parametrize("which", ["small"])
def test_top_counter_read_racing(which):
    run_top(which, __file__, "read_racing_updates")
