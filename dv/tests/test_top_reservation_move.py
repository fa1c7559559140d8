# Reservation moved off a full queue by a commit that keeps the shared pool size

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
    register,
    settings_with,
    wait_applied,
)
from tb.bench import run_top  # noqa: E402
from tb.review_env import ReviewEnv  # noqa: E402

FULL_PORT = 0
FULL_CLASS = 0
MOVED_PORT = 2
MOVED_CLASS = 1
RESERVATION = 6000
FRAME_CELLS = 10
COMMIT_MARGIN = 512


@cocotb.test()
async def reservation_moved(dut):
    env = ReviewEnv(dut, watchdog=2_000_000)
    await env.start()
    geometry = env.geometry
    ports = geometry.num_ports
    full = queue_of(FULL_PORT, FULL_CLASS)
    moved = queue_of(MOVED_PORT, MOVED_CLASS)
    shared_size = geometry.num_pages - COMMIT_MARGIN - RESERVATION
    profiles = {class_id: ClassProfile(scheduled=True, overflow=False) for class_id in (FULL_CLASS, MOVED_CLASS)}
    await apply_settings(env, settings_with(env, reservations={full: RESERVATION}, shared_size=shared_size,
                                            profiles=profiles))
    env.scheduler.enabled = True

    # Fill one scheduled queue's reservation with unicast frames and hold it
    hold_ports(env, [FULL_PORT, MOVED_PORT])
    sources = [port for port in range(ports) if port not in (FULL_PORT, MOVED_PORT)]
    for number in range(RESERVATION // FRAME_CELLS):
        env.send(env.forwarding.unicast(sources[number % len(sources)], FULL_PORT, FRAME_CELLS * CELL_BYTES - 5,
                                        class_id=FULL_CLASS))
    await env.wait_for(env.sources_idle, 100_000, "reserved frames queued")
    await env.cycles(1_000)
    env.log.info("queue %d holds %d cells, %d pages free", full, await register(env, "DEPTH", full),
                 env.free_count())

    # Move the whole reservation to another queue with the same shared pool size. The check accepts it, and the
    # recomputed shared use of the full queue is far above the pool, so the commit must wait pending.
    applied = (await register(env, "COMMIT_STATUS")) >> 16
    status = await apply_settings(env, settings_with(env, reservations={full: 0, moved: RESERVATION}), wait=False,
                                  limit=2_000)
    await env.cycles(1_000)
    status = await register(env, "COMMIT_STATUS")
    env.log.info("commit moving %d reserved cells from queue %d to queue %d: COMMIT_STATUS 0x%08x, SHARED_USE %d, "
                 "%d pages free", RESERVATION, full, moved, status, await register(env, "SHARED_USE"),
                 env.free_count())
    if not status & PENDING or status >> 16 != applied:
        env.fail(f"COMMIT_STATUS 0x{status:08x} with {RESERVATION} cells queued over the new reservation of 0, "
                 f"expected the commit pending")
    active = await register(env, "ACTIVE_RESERVATION", moved)
    if active != 0:
        env.fail(f"active reservation of queue {moved} reads {active} while the commit is pending")

    # Let the full queue drain until the recomputed use fits the pool and the commit applies
    hold_ports(env, [MOVED_PORT])
    await wait_applied(env, applied, 400_000)
    depth = await register(env, "DEPTH", full)
    env.log.info("commit applied by cycle %d with queue %d at %d cells, %d pages free", env.cycle(), full, depth,
                 env.free_count())

    # Every scheduled frame within the new reservation must be delivered, while the full queue drains
    frames = RESERVATION // FRAME_CELLS
    for number in range(frames):
        env.send(env.forwarding.unicast(sources[number % len(sources)], MOVED_PORT, FRAME_CELLS * CELL_BYTES - 5,
                                        class_id=MOVED_CLASS))
    await env.wait_for(env.sources_idle, 200_000, "frames within the moved reservation sent")
    hold_ports(env, [])
    await env.drain(limit=200_000)
    await check_idle_accounts(env)
    delivered = sum(1 for delivery in env.model.deliveries if delivery.copy.queue == moved)
    env.log.info("least margin of the third invariant %d, %d of %d frames delivered on queue %d, %s",
                 env.reserve_margin, delivered, frames, moved, env.model.stats)
    if delivered != frames:
        env.fail(f"{delivered} of {frames} frames within the reservation of queue {moved} delivered")


@pytest.mark.parametrize("which", ["small"])
def test_top_reservation_moved(which):
    run_top(which, __file__, "reservation_moved")
