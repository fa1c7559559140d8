# Queue exports around grants

import sys
from pathlib import Path

import cocotb
import pytest

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

from tb.bench import run_top  # noqa: E402
from tb.env import TopEnv  # noqa: E402
from tb.exports import LOAD_CYCLES, ExportChecker  # noqa: E402

SOURCE = 0
DESTINATION = 1
CLASS = 3
SHOWN_EDGES = LOAD_CYCLES + 3


def export_of(env, queue):
    dut = env.dut
    nonempty = int(dut.o_q_nonempty.value) >> queue & 1
    length = int(dut.o_q_head_length.value) >> (14 * queue) & 0x3FFF
    bound = int(dut.o_q_head_bound.value) >> queue & 1
    return nonempty, length, bound


async def grant_once(env, queue, label):
    """Let the scheduler take one grant, log the export at the edges after it, and return the grant."""
    scheduler = env.scheduler
    grants = []

    def take(grant):
        grants.append(grant)
        scheduler.enabled = False

    scheduler.listeners.append(take)
    scheduler.enabled = True
    await env.wait_for(lambda: grants, 2_000, f"{label}: grant", step=1)
    scheduler.listeners.remove(take)
    grant = grants[0]
    env.log.info("%s: grant at cycle %d, export length %d bound %d", label, grant.cycle, grant.length,
                 int(grant.bound))

    # Show the export at each edge after the grant
    while env.cycle() < grant.cycle + SHOWN_EDGES:
        await env.edge
        nonempty, length, bound = export_of(env, queue)
        env.log.info("%s: edge t+%d nonempty %d length %d bound %d", label, env.cycle() - grant.cycle, nonempty,
                     length, bound)
    return grant


@cocotb.test()
async def export_after_grant(dut):
    env = TopEnv(dut, watchdog=200_000)
    await env.start()
    checker = ExportChecker(env)
    forwarding = env.forwarding
    queue = DESTINATION * 8 + CLASS

    # Queue two stored frames, then grant the first one alone
    env.log.info("two stored frames on queue %d, one grant", queue)
    for length in (300, 1000):
        env.send(forwarding.unicast(SOURCE, DESTINATION, length, class_id=CLASS))
    await env.wait_for(env.sources_idle, 20_000, "stored frames sent")
    await env.cycles(200)
    await grant_once(env, queue, "stored next head")
    await env.drain(limit=20_000)

    # Grant a stored frame while a slow cut-through frame behind it is still being written
    env.log.info("a stored frame with a slow cut-through frame behind it on queue %d, one grant", queue)
    env.scheduler.enabled = False
    env.set_ingress_gaps(0.2, ports=[SOURCE])
    env.send(forwarding.unicast(SOURCE, DESTINATION, 200, class_id=CLASS))
    env.send(forwarding.unicast(SOURCE, DESTINATION, 3000, class_id=CLASS, cut_through=True))
    await env.wait_for(lambda: env.model.rx[SOURCE] is not None and env.model.rx[SOURCE].beats > 48, 20_000,
                       "cut-through frame past its sixth cell", step=1)
    await grant_once(env, queue, "cut-through next head")
    await env.drain(limit=60_000)

    # Many frames on a few queues with grants back to back
    env.log.info("mixed stored and cut-through frames with an eager scheduler")
    env.set_ingress_gaps(0.5)
    ports = env.geometry.num_ports
    rng = env.rng
    for number in range(6 * ports):
        src = number % ports
        env.send(forwarding.unicast(src, rng.randrange(2), rng.randint(1, 2500), class_id=rng.choice((2, 5)),
                                    cut_through=rng.random() < 0.5))
    await env.drain(limit=150_000)
    checker.finish()


@pytest.mark.parametrize("which", ["small"])
def test_top_export_after_grant(which):
    run_top(which, __file__, "export_after_grant")
