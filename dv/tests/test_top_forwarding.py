# Jumbo, cut-through and broadcast frames

import sys
from pathlib import Path

import cocotb
import pytest

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

from model.geometry import MAX_FRAME_LEN, cells_of  # noqa: E402
from tb.bench import run_top  # noqa: E402
from tb.env import TopEnv  # noqa: E402
from tb.traffic import keep_gap  # noqa: E402

# Jumbo frames held at once stay below the shared threshold of the reset settings (about 29 frames)
JUMBO_HOLD_LIMIT = 24


@cocotb.test()
async def jumbo_frames(dut):
    env = TopEnv(dut, watchdog=300_000)
    await env.start()
    ports = env.geometry.num_ports
    banks = env.geometry.num_banks
    rng = env.rng

    # Hold jumbo frames, each on its own queue, until every awake bank took cells of them. The power
    # manager may wake banks while they fill, so the awake set is read again at each check.
    env.log.info("jumbo frames of about %d bytes, %d cells each, held until they span every awake bank",
                 MAX_FRAME_LEN, cells_of(MAX_FRAME_LEN))
    before = env.counters()["bank_writes"]
    per_bank = [0] * banks

    def unwritten_awake():
        awake = int(dut.u_top.bank_awake.value)
        return [bank for bank in range(banks) if awake >> bank & 1 and not per_bank[bank]]

    held = 0
    while held < JUMBO_HOLD_LIMIT and (held == 0 or unwritten_awake()):
        for _ in range(ports):
            src = held % ports
            dst = (held + held // ports) % ports
            class_id = (held // ports) % 8
            env.send(env.forwarding.frame(src, 1 << dst, MAX_FRAME_LEN - rng.randrange(3), class_id=class_id,
                                          cut_through=held % 2 == 1))
            held += 1
        await env.wait_for(env.sources_idle, 100_000, "jumbo frames sent")
        await env.cycles(200)
        per_bank = [a - b for a, b in zip(env.counters()["bank_writes"], before)]
        env.log.info("%d jumbo frames held, cells written per bank: %s, awake banks 0x%x", held, per_bank,
                     int(dut.u_top.bank_awake.value))
    missed = unwritten_awake()
    await env.drain(limit=200_000)
    assert not missed, f"{held} jumbo frames did not reach awake banks {missed}: {per_bank}"


@cocotb.test()
async def cut_through(dut):
    env = TopEnv(dut, watchdog=300_000)
    await env.start()
    ports = env.geometry.num_ports
    rng = env.rng
    forwarding = env.forwarding
    scheduler = env.scheduler
    scheduler.enabled = True

    # Slow writers, eager scheduler: the walker starts right behind the writer
    env.log.info("cut-through frames with slow writers and an eager scheduler")
    env.set_ingress_gaps(0.4)
    bound_grants = []
    scheduler.listeners.append(lambda grant: grant.bound and bound_grants.append(grant))
    for number in range(8 * ports):
        src = number % ports
        length = rng.choice([65, 128, 129, rng.randint(130, 2000), rng.randint(2000, 6000)])
        env.send(forwarding.frame(src, forwarding.random_map(0.3), length, class_id=rng.randrange(8),
                                  cut_through=True, noise=True))
    await env.drain(limit=150_000)
    env.log.info("%d grants saw the bound flag", len(bound_grants))
    assert bound_grants, "no grant happened while a writer was active"


@cocotb.test()
async def cut_through_abort(dut):
    env = TopEnv(dut, watchdog=300_000)
    await env.start()
    ports = env.geometry.num_ports
    rng = env.rng
    forwarding = env.forwarding
    env.scheduler.enabled = True

    # Aborted frames: error bit on the last beat, tkeep gap and over-length after the first cell
    env.log.info("aborted cut-through frames")
    env.set_ingress_gaps(0.6)
    for number in range(3 * ports):
        src = number % ports
        cause = number % 3
        length = rng.randint(65, 3000) if cause != 2 else MAX_FRAME_LEN + rng.randint(1, 100)
        spec = forwarding.frame(src, forwarding.random_map(0.3), length, class_id=rng.randrange(8), cut_through=True)
        if cause == 0:
            spec.error = True
        elif cause == 1:
            keep, beat = keep_gap(rng, length)
            while beat < 8:
                keep, beat = keep_gap(rng, length)
            spec.keep = keep
        env.send(spec)
        env.send(forwarding.frame(src, forwarding.random_map(0.3), rng.randint(1, 400), class_id=rng.randrange(8),
                                  cut_through=rng.random() < 0.5))
    await env.drain(limit=300_000)
    stats = env.model.stats
    env.log.info("cut-through: %s", stats)
    assert stats.get("delivered_aborted", 0) > 0


@cocotb.test()
async def broadcast(dut):
    env = TopEnv(dut, watchdog=200_000)
    await env.start()
    ports = env.geometry.num_ports
    rng = env.rng
    forwarding = env.forwarding
    scheduler = env.scheduler
    everyone = (1 << ports) - 1

    # Queue broadcast frames with the scheduler off, then release every port in one cycle
    for round_number, length in enumerate([1, 64, 65, 200, 1500, 64, 9000, 128]):
        class_id = 6 + round_number % 2
        for _ in range(2):
            src = rng.randrange(ports)
            env.send(forwarding.frame(src, everyone, length, class_id=class_id,
                                      cut_through=length > 64 and rng.random() < 0.5))
        await env.wait_for(env.sources_idle, 20000, "broadcast frames sent")
        await env.cycles(100)
        scheduler.enabled = True
        grants = []
        scheduler.listeners = [grants.append]
        await env.drain(limit=60_000)
        scheduler.enabled = False
        cycles = sorted(grant.cycle for grant in grants)
        env.log.info("broadcast of %d bytes: grants at %s", length, cycles[:ports])
        assert cycles[ports - 1] - cycles[0] == ports - 1, f"first {ports} grants not on consecutive cycles: {cycles}"


@pytest.mark.parametrize("which", ["small"])
def test_top_jumbo(which):
    run_top(which, __file__, "jumbo_frames")


@pytest.mark.parametrize("which", ["small"])
def test_top_cut_through(which):
    run_top(which, __file__, "cut_through")


@pytest.mark.parametrize("which", ["small"])
def test_top_cut_through_abort(which):
    run_top(which, __file__, "cut_through_abort")


@pytest.mark.parametrize("which", ["small", "large"])
def test_top_broadcast(which):
    run_top(which, __file__, "broadcast")
