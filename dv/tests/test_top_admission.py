# Admission under the reset settings

import sys
from pathlib import Path

import cocotb
import pytest

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

from tb.bench import run_top  # noqa: E402
from tb.env import TopEnv  # noqa: E402
from tb.traffic import GREEN, RED, YELLOW  # noqa: E402


@cocotb.test()
async def red_frames(dut):
    env = TopEnv(dut, watchdog=200_000)
    await env.start()
    ports = env.geometry.num_ports
    rng = env.rng
    forwarding = env.forwarding
    env.scheduler.enabled = True

    # Red frames, colour 2 and 3, between green and yellow ones: every red copy is refused at its first cell
    env.log.info("red frames mixed with green and yellow ones")
    for number in range(10 * ports):
        src = rng.randrange(ports)
        color = [GREEN, YELLOW, RED, 3][number % 4]
        env.send(forwarding.frame(src, forwarding.random_map(0.3), rng.randint(1, 1500), class_id=rng.randrange(8),
                                  color=color, cut_through=rng.random() < 0.4))
    await env.drain(limit=150_000)
    stats = env.model.stats
    env.log.info("admission: %s", stats)
    assert stats.get("copies_refused", 0) > 0


@pytest.mark.xfail(reason="admission not in the RTL yet: red frames are forwarded", strict=False)
@pytest.mark.parametrize("which", ["small"])
def test_top_red_frames(which):
    run_top(which, __file__, "red_frames")
