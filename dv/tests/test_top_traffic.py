# Random unicast and multicast traffic, and ingress discards

import sys
from pathlib import Path

import cocotb
import pytest

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

from model.geometry import MAX_FRAME_LEN  # noqa: E402
from tb.bench import run_top  # noqa: E402
from tb.env import TopEnv  # noqa: E402
from tb.traffic import GREEN, YELLOW, keep_gap  # noqa: E402


def random_length(rng):
    pick = rng.random()
    if pick < 0.5:
        return rng.randint(1, 130)
    if pick < 0.9:
        return rng.randint(131, 1600)
    return rng.randint(1601, 4000)


@cocotb.test()
async def random_mix(dut):
    env = TopEnv(dut, watchdog=300_000)
    await env.start()
    ports = env.geometry.num_ports
    rng = env.rng
    forwarding = env.forwarding

    # Random requests, some on empty queues, and random stalls on both sides
    scheduler = env.scheduler
    scheduler.enabled = True
    scheduler.request_share = 0.5
    scheduler.random_class_share = 0.2
    for port in range(ports):
        env.set_backpressure(rng.choice([0.5, 0.8, 1.0]), [port])
        env.set_ingress_gaps(rng.choice([0.7, 1.0]), [port])

    # Fewer frames per port on the large build, whose simulation is slower
    frames = (40 if ports <= 6 else 15) * ports
    env.log.info("random mix: %d frames, unicast and multicast, store-and-forward and cut-through", frames)
    for number in range(frames):
        src = rng.randrange(ports)
        spec = forwarding.frame(src, forwarding.random_map(0.35), random_length(rng),
                                class_id=rng.randrange(8), color=rng.choice([GREEN, YELLOW]),
                                cut_through=rng.random() < 0.3, noise=True)
        env.send(spec)
        if number % ports == 0:
            await env.cycles(rng.randrange(0, 120))
    await env.drain(limit=100_000)

    stats = env.model.stats
    env.log.info("random mix: %d copies delivered, %d cut-through frames, %d grants",
                 stats.get("delivered", 0), stats.get("cut_through_frames", 0), scheduler.grant_count)
    assert stats.get("delivered", 0) == stats.get("copies_queued", 0)


@cocotb.test()
async def ingress_discards(dut):
    env = TopEnv(dut, watchdog=200_000)
    await env.start()
    ports = env.geometry.num_ports
    rng = env.rng
    forwarding = env.forwarding
    env.scheduler.enabled = True
    env.set_backpressure(0.8)

    # Bad frames of every cause, store-and-forward and cut-through, between good ones
    env.log.info("tkeep gaps, over-length frames and error bits, with good frames between them")
    expected = {"tkeep_gap": 0, "over_length": 0, "error_bit": 0}
    for number in range(24):
        src = number % ports
        cause = ("tkeep_gap", "over_length", "error_bit")[number % 3]
        cut_through = number % 2 == 1
        if cause == "over_length":
            length = MAX_FRAME_LEN + rng.choice([1, 2, 64, 700])
        else:
            length = rng.choice([rng.randint(1, 64), rng.randint(65, 600), rng.randint(601, 3000)])
        spec = forwarding.frame(src, forwarding.random_map(0.4), length, class_id=rng.randrange(8),
                                cut_through=cut_through, noise=True)
        if cause == "tkeep_gap":
            spec.keep, _ = keep_gap(rng, length)
        spec.error = cause == "error_bit"
        env.send(spec)
        env.send(forwarding.frame(src, forwarding.random_map(0.4), rng.randint(1, 300), class_id=rng.randrange(8)))
        if not cut_through or length <= 64:
            expected[cause] += 1

    # Frames with an empty port map
    for src in range(ports):
        env.send(forwarding.frame(src, 0, rng.randint(1, 500)))
    await env.drain(limit=150_000)

    stats = env.model.stats
    env.log.info("discards: %s", {key: value for key, value in stats.items() if key.startswith("discard")})
    env.log.info("aborted cut-through copies delivered: %d", stats.get("delivered_aborted", 0))
    assert stats.get("no_destination", 0) == ports
    assert stats.get("delivered_aborted", 0) > 0


@pytest.mark.parametrize("which", ["small", "large"])
def test_top_random_mix(which):
    run_top(which, __file__, "random_mix")


@pytest.mark.parametrize("which", ["small"])
def test_top_ingress_discards(which):
    run_top(which, __file__, "ingress_discards")
