# Reserved and shared cells of one scheduled queue from two ingress ports

import sys
from pathlib import Path

import cocotb
import pytest

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

from model import queue_of  # noqa: E402
from model.geometry import CELL_BYTES  # noqa: E402
from tb.admission import (  # noqa: E402
    apply_settings,
    check_accounts,
    check_idle_accounts,
    hold_ports,
    read_counter,
    register,
    settings_with,
)
from tb.bench import run_top  # noqa: E402
from tb.review_env import ReviewEnv  # noqa: E402

SCHEDULED = 7
DESTINATION = 3
RESERVED_PORT = 0
SHARED_PORT = 1
RESERVATION = 12
INGRESS_LIMIT = 40
ROUNDS = 12
BEST_EFFORT = 2


def cells_frame(env, src, cells, class_id=SCHEDULED):
    return env.forwarding.unicast(src, DESTINATION, cells * CELL_BYTES - env.rng.randrange(CELL_BYTES),
                                  class_id=class_id)


async def queued(env, what):
    await env.wait_for(env.sources_idle, 20_000, what)
    await env.cycles(200)


async def ingress_shared(env):
    return [await register(env, "INGRESS_SHARED", port) for port in (RESERVED_PORT, SHARED_PORT)]


@cocotb.test()
async def overflow_two_ports(dut):
    env = ReviewEnv(dut, watchdog=1_500_000)
    await env.start()
    queue = queue_of(DESTINATION, SCHEDULED)
    shared_size = env.geometry.num_pages - 512 - RESERVATION
    settings = settings_with(env, reservations={queue: RESERVATION}, shared_size=shared_size,
                             ingress_limit={SHARED_PORT: INGRESS_LIMIT})
    await apply_settings(env, settings)
    env.scheduler.enabled = True

    # Fill the reservation from one port, then overflow into the shared pool from the other
    hold_ports(env, [DESTINATION])
    env.send(cells_frame(env, RESERVED_PORT, RESERVATION))
    await queued(env, "reserved frame queued")
    env.send(cells_frame(env, SHARED_PORT, 6))
    await queued(env, "overflow frame queued")
    await check_accounts(env, [queue])
    shared = await ingress_shared(env)
    env.log.info("reserved frame from port %d and overflow frame from port %d queued: DEPTH %d, INGRESS_SHARED %s",
                 RESERVED_PORT, SHARED_PORT, await register(env, "DEPTH", queue), shared)
    if shared != [0, 6]:
        env.fail(f"INGRESS_SHARED of ports {RESERVED_PORT} and {SHARED_PORT} read {shared}, expected [0, 6]")

    # The reserved frame leaves first, and the overflow frame still owes its six shared cells to its port
    hold_ports(env, [])
    await env.drain(limit=40_000)
    await check_idle_accounts(env)

    # Interleaved frames from both ports, sent while the queue is held or drained
    for round_number in range(ROUNDS):
        held = round_number % 3 != 2
        hold_ports(env, [DESTINATION] if held else [])
        for _ in range(env.rng.randint(2, 5)):
            for src in env.rng.sample([RESERVED_PORT, SHARED_PORT], 2):
                env.send(cells_frame(env, src, env.rng.randint(1, 10)))
            await env.cycles(env.rng.randint(0, 300))
        await queued(env, f"round {round_number} queued")
        if held:
            await check_accounts(env, [queue])
        env.log.info("round %d (%s): DEPTH %d, INGRESS_SHARED %s", round_number, "held" if held else "granted",
                     await register(env, "DEPTH", queue), await ingress_shared(env))
        hold_ports(env, [])
        await env.drain(limit=60_000)
        shared = await ingress_shared(env)
        if shared != [0, 0]:
            env.fail(f"round {round_number}: INGRESS_SHARED of ports {RESERVED_PORT} and {SHARED_PORT} read "
                     f"{shared} once idle")
    await check_idle_accounts(env)

    # The overflow port still gets best-effort frames in within its ingress limit
    hold_ports(env, [DESTINATION])
    for _ in range(4):
        env.send(cells_frame(env, SHARED_PORT, 8, class_id=BEST_EFFORT))
    await queued(env, "best-effort frames queued")
    await check_accounts(env, [queue, queue_of(DESTINATION, BEST_EFFORT)])
    admitted = await read_counter(env, "ADMIT_FRAMES", queue_of(DESTINATION, BEST_EFFORT))
    shared = await ingress_shared(env)
    env.log.info("best-effort frames from port %d after the rounds: %d admitted, INGRESS_SHARED %s", SHARED_PORT,
                 admitted, shared)
    if admitted != 4 or shared != [0, 32]:
        env.fail(f"{admitted} of 4 best-effort frames of 8 cells admitted under an ingress limit of {INGRESS_LIMIT}, "
                 f"INGRESS_SHARED {shared}, expected [0, 32]")
    hold_ports(env, [])
    await env.drain(limit=40_000)
    await check_idle_accounts(env)
    env.log.info("every account back at zero after %d frames: %s", env.model.stats.get("delivered", 0),
                 env.model.stats)


@pytest.mark.parametrize("which", ["small"])
def test_top_review_overflow_two_ports(which):
    run_top(which, __file__, "overflow_two_ports")
