# Copy pool kept by a reservation move that waits pending

import sys
from pathlib import Path

import cocotb
import pytest

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

from model import ClassProfile, queue_of  # noqa: E402
from model.geometry import CELL_BYTES  # noqa: E402
from tb.admission import (  # noqa: E402
    PENDING,
    apply_settings,
    check_idle_accounts,
    hold_ports,
    read_counter,
    register,
    settings_with,
    wait_applied,
)
from tb.bench import run_top  # noqa: E402
from tb.regs import IRQ_BITS  # noqa: E402
from tb.review_env import ReviewEnv  # noqa: E402

FIRST_CLASS = 0
SECOND_CLASS = 1
COMMIT_MARGIN = 512

# Reservations of the second class, per queue, small enough that the free pages cover them after the first fill
SECOND_RESERVATION = 200


def broadcast_frames(env, class_id, count):
    """Send one-cell frames to every port, spread over the ingress ports."""
    ports = env.geometry.num_ports
    every = (1 << ports) - 1
    for number in range(count):
        env.send(env.forwarding.frame(number % ports, every, env.rng.randint(1, CELL_BYTES), class_id=class_id))


async def queued(env, copies, what, limit=200_000):
    await env.wait_for(env.sources_idle, limit, what)
    await env.cycles(2_000)
    env.log.info("%s by cycle %d: the model holds %d copies, %d queued in all", what, env.cycle(),
                 len(env.model.outstanding()), copies)


@cocotb.test()
async def copy_pool_kept(dut):
    env = ReviewEnv(dut, watchdog=3_000_000)
    await env.start()
    geometry = env.geometry
    ports = geometry.num_ports
    pages = geometry.num_pages

    # Every page but the commit margin reserved to the first class on every port, with no shared pool
    first = (pages - COMMIT_MARGIN) // ports
    profiles = {class_id: ClassProfile(scheduled=True, overflow=False) for class_id in (FIRST_CLASS, SECOND_CLASS)}
    settings = settings_with(env, reservations={queue_of(port, FIRST_CLASS): first for port in range(ports)},
                             shared_size=0, profiles=profiles)
    await apply_settings(env, settings)
    env.scheduler.enabled = True
    hold_ports(env, range(ports))

    # Fill the first class's reservations with one-cell broadcast frames, one page for each copy on every port
    broadcast_frames(env, FIRST_CLASS, first)
    await queued(env, first * ports, "first-class copies queued")
    depth = [await register(env, "DEPTH", queue_of(port, FIRST_CLASS)) for port in range(ports)]
    if depth != [first] * ports:
        env.fail(f"DEPTH of the first-class queues reads {depth}, expected {first} each")

    # Move the reservations to the second class with the pool size kept. The first-class copies are shared use under
    # the new reservations, far above the pool of 0, so the commit must wait pending while they are queued.
    free = env.free_count()
    reservations = {queue_of(port, FIRST_CLASS): 0 for port in range(ports)}
    reservations.update({queue_of(port, SECOND_CLASS): SECOND_RESERVATION for port in range(ports)})
    if free < SECOND_RESERVATION * ports:
        env.fail(f"{free} free pages do not cover reservations of {SECOND_RESERVATION * ports}")
    applied = (await register(env, "COMMIT_STATUS")) >> 16
    await apply_settings(env, settings_with(env, reservations=reservations), wait=False)
    await env.cycles(1_000)
    status = await register(env, "COMMIT_STATUS")
    env.log.info("reservations moved to class %d at cycle %d with %d pages free, COMMIT_STATUS 0x%08x",
                 SECOND_CLASS, env.cycle(), free, status)
    if not status & PENDING or status >> 16 != applied:
        env.fail(f"COMMIT_STATUS 0x{status:08x} with {first * ports} copies over the new reservations, expected the "
                 f"commit pending")

    # Offer the second class's fill while the commit is pending, which took the copies past the number of pages
    # when such a commit applied at once. Its cells are now refused at admission, and no copy entry may run out.
    refused_before = env.model.stats.get("copies_refused_either", 0)
    await register(env, "IRQ_STATUS", value=(1 << len(IRQ_BITS)) - 1)
    broadcast_frames(env, SECOND_CLASS, SECOND_RESERVATION)
    await queued(env, first * ports, "second-class frames offered while pending")

    # Drain the first class, so that the commit applies, then fill the second class's reservations
    hold_ports(env, [])
    await wait_applied(env, applied, 400_000)
    env.log.info("commit applied by cycle %d", env.cycle())
    hold_ports(env, range(ports))
    broadcast_frames(env, SECOND_CLASS, SECOND_RESERVATION)
    await queued(env, SECOND_RESERVATION * ports, "second-class copies queued")
    depth = [await register(env, "DEPTH", queue_of(port, SECOND_CLASS)) for port in range(ports)]
    if depth != [SECOND_RESERVATION] * ports:
        env.fail(f"DEPTH of the second-class queues reads {depth}, expected {SECOND_RESERVATION} each")

    hold_ports(env, [])
    await env.drain(limit=400_000)
    await env.cycles(600)
    dropped = 0
    for port in range(ports):
        for class_id in (FIRST_CLASS, SECOND_CLASS):
            dropped += await read_counter(env, "DROP_COPY_POOL", queue_of(port, class_id))
    missing = env.model.stats.get("copies_refused_either", 0) - refused_before
    delivered = env.model.stats.get("delivered", 0)
    irqs = {name for bit, name in enumerate(IRQ_BITS) if (await register(env, "IRQ_STATUS")) >> bit & 1}
    env.log.info("%d first-class and %d second-class copies queued: %d delivered, %d not decided for sure, "
                 "DROP_COPY_POOL %d in all, interrupts %s", first * ports, SECOND_RESERVATION * ports, delivered,
                 missing, dropped, sorted(irqs))
    if dropped or "COPY_POOL_EMPTY" in irqs:
        env.fail(f"DROP_COPY_POOL {dropped}, interrupts {sorted(irqs)}, with settings the commit check accepted")
    if delivered != (first + SECOND_RESERVATION) * ports:
        env.fail(f"{delivered} copies delivered, expected {(first + SECOND_RESERVATION) * ports}")
    await check_idle_accounts(env)
    if env.free_count() != pages:
        env.fail(f"free_count {env.free_count()} once idle")


@pytest.mark.parametrize("which", ["small"])
def test_top_copy_pool_kept(which):
    run_top(which, __file__, "copy_pool_kept")
