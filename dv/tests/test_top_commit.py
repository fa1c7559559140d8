# Commits of reservations and the shared pool under traffic

import sys
from pathlib import Path

import cocotb
import pytest

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

from model import queue_of  # noqa: E402
from tb.admission import (  # noqa: E402
    APPLY,
    BUSY,
    CANCEL,
    PENDING,
    REFUSED,
    apply_settings,
    check_accounts,
    check_idle_accounts,
    hold_ports,
    register,
    settings_with,
    wait_applied,
)
from tb.bench import run_top  # noqa: E402
from tb.env import TopEnv  # noqa: E402
from tb.traffic import TrafficLoop  # noqa: E402

SCHEDULED = 7
R_BUSY = 1 << 13
CONGESTED_PORTS = (0, 1, 2)
SCHEDULED_PORTS = (3, 4)


class Traffic(TrafficLoop):
    """Best effort onto slow ports and a scheduled stream onto two others, until stopped."""

    def __init__(self, env):
        super().__init__(env)
        self.scheduled = []

    async def _run(self):
        env = self.env
        rng = env.rng
        forwarding = env.forwarding
        ports = env.geometry.num_ports
        sources = [port for port in range(ports) if port not in CONGESTED_PORTS]
        number = 0
        while self.running:
            for src in sources:
                if env.sources[src].count() < 2:
                    env.send(forwarding.unicast(src, rng.choice(CONGESTED_PORTS), rng.randint(1, 256),
                                                class_id=rng.randrange(3)))
            if number % 8 == 0:
                spec = forwarding.unicast(rng.randrange(ports), rng.choice(SCHEDULED_PORTS), rng.randint(64, 300),
                                          class_id=SCHEDULED)
                self.scheduled.append(spec)
                env.send(spec)
            number += 1
            await env.cycles(16)


async def quiet_check(env, traffic, label):
    # Stop the arrivals and the grants, so that the registers and the model hold still while they are compared
    env.log.info("%s: accounts with the traffic stopped", label)
    traffic.stop()
    await env.wait_for(env.sources_idle, 20_000, "arrivals stopped")
    hold_ports(env, range(env.geometry.num_ports))
    await env.cycles(200)
    await check_accounts(env)
    hold_ports(env, [])
    traffic.start()


@cocotb.test()
async def commits_under_traffic(dut):
    env = TopEnv(dut, watchdog=600_000)
    await env.start()
    pages = env.geometry.num_pages
    env.scheduler.enabled = True
    env.set_backpressure(0.15, CONGESTED_PORTS)
    scheduled_queues = [queue_of(port, SCHEDULED) for port in SCHEDULED_PORTS]

    def reserve(cells):
        return {queue: cells for queue in scheduled_queues}

    # Reservations from zero with a smaller pool, then congestion on the slow ports
    await apply_settings(env, settings_with(env, shared_size=1536, reservations=reserve(64)))
    traffic = Traffic(env)
    traffic.start()
    await env.cycles(4000)
    await quiet_check(env, traffic, "reservations of 64")

    # Raise the reservations under traffic, then lower them while the pool grows
    await apply_settings(env, settings_with(env, reservations=reserve(128)))
    await env.cycles(2000)
    await quiet_check(env, traffic, "reservations of 128")
    await apply_settings(env, settings_with(env, shared_size=2048, reservations=reserve(32)))
    await env.cycles(2000)
    await quiet_check(env, traffic, "reservations of 32, pool of 2048")

    # Lower the pool below its use: the commit waits, refuses other commits and blocks shadow writes
    used = await register(env, "SHARED_USE") & 0xFFFF
    target = max(64, used // 3)
    env.log.info("shared use %d, commit of a pool of %d", used, target)
    status = await apply_settings(env, settings_with(env, shared_size=target, reservations=reserve(48)), wait=False)
    if env.model.commit_held(env.cycle()):
        assert status & PENDING, f"COMMIT_STATUS 0x{status:08x} not pending with shared use above the new pool"
    await register(env, "SHARED_SIZE", value=pages // 2, error=True)
    await register(env, "COMMIT", value=APPLY)
    status = await register(env, "COMMIT_STATUS")
    env.log.info("second APPLY while pending: COMMIT_STATUS 0x%08x", status)
    assert status & REFUSED and status & R_BUSY, f"COMMIT_STATUS 0x{status:08x} after an APPLY while pending"

    # Cancel it, commit it again, and let the queues drain until it applies
    await register(env, "COMMIT", value=CANCEL)
    env.model.commit_cancelled()
    status = await register(env, "COMMIT_STATUS")
    assert not status & (PENDING | BUSY), f"COMMIT_STATUS 0x{status:08x} after CANCEL"
    await env.cycles(500)
    applied = (await register(env, "COMMIT_STATUS")) >> 16
    await apply_settings(env, settings_with(env, shared_size=target, reservations=reserve(48)), wait=False)
    traffic.stop()
    env.set_backpressure(1.0)
    await wait_applied(env, applied, 60_000)
    env.log.info("pending commit applied at cycle %d", env.cycle())
    traffic.start()
    await env.cycles(2000)
    await quiet_check(env, traffic, f"pool of {target}")

    traffic.stop()
    await env.drain(limit=200_000)
    await check_idle_accounts(env)
    # Only the scheduled stream uses the scheduled class, and stream IDs come round again in a run this long
    sent = [d for d in env.model.deliveries if d.copy.class_id == SCHEDULED]
    env.log.info("scheduled frames: %d of %d sent; %s", len(sent), len(traffic.scheduled), env.model.stats)
    assert len(sent) == len(traffic.scheduled), "scheduled frames lost across the commits"


@pytest.mark.parametrize("which", ["small"])
def test_top_commits_under_traffic(which):
    run_top(which, __file__, "commits_under_traffic")
