# Unicast smoke test of the top level

import sys
from pathlib import Path

import cocotb
import pytest

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

from model.geometry import MAX_FRAME_LEN  # noqa: E402
from tb.bench import run_top  # noqa: E402
from tb.env import TopEnv  # noqa: E402


@cocotb.test()
async def unicast_lengths(dut):
    env = TopEnv(dut, watchdog=200_000)
    await env.start()
    ports = env.geometry.num_ports
    rng = env.rng
    env.scheduler.enabled = True

    # Every length from 1 to 200 on rotating port pairs, back to back
    env.log.info("lengths 1 to 200, back to back, random egress backpressure")
    env.set_backpressure(0.7)
    for length in range(1, 201):
        src = length % ports
        env.send(env.forwarding.unicast(src, (src + length // ports) % ports, length, class_id=rng.randrange(8)))
    await env.drain()

    # Gapped arrivals and long frames
    env.log.info("gapped arrivals and long frames up to %d bytes", MAX_FRAME_LEN)
    lengths = [256, 1500, 4096, 9000, MAX_FRAME_LEN - 1, MAX_FRAME_LEN]
    for length in lengths:
        src = rng.randrange(ports)
        env.send(env.forwarding.unicast(src, rng.randrange(ports), length, class_id=rng.randrange(8)))
        await env.cycles(rng.randrange(1, 200))
    await env.drain(limit=60000)

    delivered = env.model.stats.get("delivered", 0)
    env.log.info("smoke: %d frames delivered, %d grants", delivered, env.scheduler.grant_count)
    assert delivered == 200 + len(lengths)


@pytest.mark.parametrize("which", ["small"])
def test_top_smoke(which):
    run_top(which, __file__, "unicast_lengths")
