# Admission: colours, ingress limits, refused copies, returned charges, discards and backlog

import itertools
import sys
from pathlib import Path

import cocotb
import pytest

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

from model import queue_of  # noqa: E402
from model.geometry import BEATS_PER_CELL, CELL_BYTES  # noqa: E402
from tb.admission import (  # noqa: E402
    apply_settings,
    check_accounts,
    check_idle_accounts,
    hold_ports,
    read_counter,
    refused,
    register,
    scheduled_profiles,
    settings_with,
)
from tb.bench import run_top  # noqa: E402
from tb.env import TopEnv  # noqa: E402
from tb.traffic import GREEN, RED, YELLOW  # noqa: E402

SCHEDULED = 7


async def send_all(env, specs, limit=60_000):
    for spec in specs:
        env.send(spec)
    await env.wait_for(env.sources_idle, limit, f"{len(specs)} frames sent")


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


@cocotb.test()
async def yellow_frames(dut):
    env = TopEnv(dut, watchdog=300_000)
    await env.start()
    rng = env.rng
    forwarding = env.forwarding
    ports = env.geometry.num_ports
    shared_size = 1024
    await apply_settings(env, settings_with(env, shared_size=shared_size))

    # One held queue, fed from every other port with one-cell frames
    queue_port = 0
    class_id = 1
    queue = queue_of(queue_port, class_id)
    sources = [port for port in range(ports) if port != queue_port]
    env.scheduler.enabled = True
    hold_ports(env, [queue_port])

    def frames(count, color):
        return [forwarding.unicast(sources[number % len(sources)], queue_port, rng.randint(1, CELL_BYTES),
                                   class_id=class_id, color=color) for number in range(count)]

    # Yellow fills to a quarter of the free shared pool, green to all of it, then yellow is refused outright
    phases = [("yellow below its threshold", YELLOW, 100), ("yellow up to its threshold", YELLOW, 150),
              ("green up to its threshold", GREEN, 360), ("yellow above its threshold", YELLOW, 60),
              ("green at its threshold", GREEN, 60)]
    for label, color, count in phases:
        env.log.info("%s: %d frames", label, count)
        await send_all(env, frames(count, color))
        await env.cycles(100)
        band = env.model.depth(queue)
        env.log.info("model Q of queue %d: %d to %d", queue, band.low, band.high)
    await check_accounts(env, queues=[queue])

    yellow = refused(env, "threshold", YELLOW)
    env.log.info("refused for sure: %d yellow, %d green", len(yellow), len(refused(env, "threshold", GREEN)))
    hold_ports(env, [])
    await env.drain(limit=100_000)
    await check_idle_accounts(env)
    assert len(yellow) >= 50, f"only {len(yellow)} yellow copies refused for sure"


@cocotb.test()
async def ingress_limit(dut):
    env = TopEnv(dut, watchdog=300_000)
    await env.start()
    rng = env.rng
    forwarding = env.forwarding
    limited = 1
    other = 2
    best_effort_port = 0
    scheduled_port = 3
    scheduled_queue = queue_of(scheduled_port, SCHEDULED)
    reserved = 96
    limit = 100

    # Scheduled and best-effort traffic from one ingress port, whose limit counts shared cells only
    settings = settings_with(env, shared_size=env.geometry.num_pages - 512 - reserved,
                             reservations={scheduled_queue: reserved}, ingress_limit={limited: limit})
    await apply_settings(env, settings)
    env.scheduler.enabled = True
    hold_ports(env, [best_effort_port, scheduled_port])

    env.log.info("best effort from port %d past its ingress limit of %d cells", limited, limit)
    await send_all(env, [forwarding.unicast(limited, best_effort_port, 4 * CELL_BYTES, class_id=0)
                         for _ in range(40)])
    env.log.info("best effort from port %d, which has no limit", other)
    await send_all(env, [forwarding.unicast(other, best_effort_port, 4 * CELL_BYTES, class_id=0) for _ in range(40)])
    env.log.info("scheduled frames from port %d within the reservation of %d cells", limited, reserved)
    scheduled = [forwarding.unicast(limited, scheduled_port, 4 * CELL_BYTES, class_id=SCHEDULED)
                 for _ in range(reserved // 4)]
    await send_all(env, scheduled)
    env.log.info("scheduled frames from port %d above the reservation", limited)
    await send_all(env, [forwarding.unicast(limited, scheduled_port, rng.randint(1, CELL_BYTES), class_id=SCHEDULED)
                         for _ in range(8)])
    await env.cycles(200)
    await check_accounts(env)

    by_limit = refused(env, "ingress_limit")
    env.log.info("refused for the ingress limit: %d copies, from ports %s", len(by_limit),
                 sorted({copy.frame.src for copy in by_limit}))
    hold_ports(env, [])
    await env.drain(limit=100_000)
    await check_idle_accounts(env)

    streams = {spec.stream for spec in scheduled}
    sent = [d for d in env.model.deliveries if d.copy.frame.user.stream in streams and d.copy.port == scheduled_port]
    assert len(sent) == len(scheduled), f"{len(sent)} of {len(scheduled)} scheduled frames within reservation sent"
    assert by_limit and all(copy.frame.src == limited for copy in by_limit), "ingress limit refusals"
    assert any(copy.class_id == SCHEDULED for copy in by_limit), "no scheduled copy above its reservation refused"


@cocotb.test()
async def cut_through_refusal(dut):
    env = TopEnv(dut, watchdog=300_000)
    await env.start()
    forwarding = env.forwarding
    src = 0
    short = 1
    roomy = 2
    short_queue = queue_of(short, SCHEDULED)
    roomy_queue = queue_of(roomy, SCHEDULED)
    cells = 10

    # Scheduled class without overflow: a copy past its reservation is refused at that cell
    settings = settings_with(env, shared_size=env.geometry.num_pages - 512 - 4 - 64,
                             reservations={short_queue: 4, roomy_queue: 64},
                             profiles=scheduled_profiles(overflow=False))
    await apply_settings(env, settings)
    env.scheduler.enabled = True
    hold_ports(env, [short, roomy])

    env.log.info("cut-through frames of %d cells to a queue with 4 reserved cells and one with 64", cells)
    specs = [forwarding.frame(src, 1 << short | 1 << roomy, cells * CELL_BYTES - 5, class_id=SCHEDULED,
                              cut_through=True) for _ in range(3)]
    await send_all(env, specs)
    await env.cycles(200)

    # The refused copy keeps its charges until its last beat is taken, and pays for every cell of its frame
    await check_accounts(env, queues=[short_queue, roomy_queue])
    depth = await register(env, "DEPTH", short_queue)
    expected = env.model.depth(short_queue)
    env.log.info("DEPTH of the short queue with its cut copy still queued: %d, model %d to %d", depth, expected.low,
                 expected.high)
    assert expected.low == expected.high, f"model DEPTH of the short queue open from {expected.low} to {expected.high}"
    assert depth == expected.low, f"DEPTH {depth} of the short queue, model {expected.low} for the refused copy"

    hold_ports(env, [])
    await env.drain(limit=100_000)
    await check_idle_accounts(env)
    cut = [d for d in env.model.deliveries if d.copy.port == short and d.copy.abort]
    whole = [d for d in env.model.deliveries if d.copy.port == roomy and not d.copy.abort]
    env.log.info("%d copies cut with abort at 4 cells, %d sent whole", len(cut), len(whole))
    assert len(cut) >= 1 and all(len(d.copy.expected) == 4 * CELL_BYTES for d in cut)
    assert len(whole) == len(specs)


@cocotb.test()
async def charges_returned(dut):
    env = TopEnv(dut, watchdog=400_000)
    await env.start()
    rng = env.rng
    forwarding = env.forwarding
    ports = env.geometry.num_ports
    reservations = {queue_of(port, SCHEDULED): 48 for port in range(ports)}
    settings = settings_with(env, shared_size=1536, reservations=reservations, ingress_limit={0: 200})
    await apply_settings(env, settings)
    env.scheduler.enabled = True
    env.scheduler.request_share = 0.4
    env.set_backpressure(0.6)

    # Multicast, cut-through, aborted and refused copies of every class
    env.log.info("mixed traffic with refusals, aborts and multicast")
    for number in range(30 * ports):
        src = rng.randrange(ports)
        spec = forwarding.frame(src, forwarding.random_map(0.4), rng.randint(1, 2000), class_id=rng.randrange(8),
                                color=rng.choice([GREEN, GREEN, YELLOW, RED]), cut_through=rng.random() < 0.4)
        spec.error = rng.random() < 0.05
        env.send(spec)
        if number % ports == 0:
            await env.cycles(rng.randrange(0, 200))
    await env.wait_for(env.sources_idle, 100_000, "mixed frames sent")

    # Hold every port, then compare the accounts with the model while copies wait
    hold_ports(env, range(ports))
    await env.cycles(300)
    await check_accounts(env)
    hold_ports(env, [])
    env.set_backpressure(1.0)
    await env.drain(limit=150_000)
    await check_idle_accounts(env)
    env.log.info("returns: %d copies returned their charges, %s", env.model.accounts.returns, env.model.stats)


@cocotb.test()
async def discard_mid_frame(dut):
    env = TopEnv(dut, watchdog=300_000)
    await env.start()
    forwarding = env.forwarding
    pages = env.geometry.num_pages
    src = 1
    dst = 2
    limit = 20
    env.scheduler.enabled = True

    # An ingress error on the last beat, after the frame's first pages are linked
    env.log.info("store-and-forward frame of 40 cells with the error bit on its last beat")
    spec = forwarding.unicast(src, dst, 40 * CELL_BYTES)
    spec.error = True
    await send_all(env, [spec])
    await env.drain(limit=60_000)
    await check_idle_accounts(env)

    # A copy refused by the ingress limit at cell 20, which leaves its frame without a copy
    await apply_settings(env, settings_with(env, ingress_limit={src: limit}))
    env.log.info("frames of 40 cells refused at cell %d by the ingress limit", limit)
    for _ in range(3):
        await send_all(env, [forwarding.unicast(src, dst, 40 * CELL_BYTES)])
        await env.wait_for(lambda: env.free_count() == pages, 4000, "pages of the refused frame freed")
    await env.drain(limit=60_000)
    await check_idle_accounts(env)

    by_limit = refused(env, "ingress_limit")
    env.log.info("refused at cells %s, discarded %d", [copy.refused_cell for copy in by_limit],
                 env.model.stats.get("discarded", 0))
    assert len(by_limit) == 3 and all(copy.refused_cell == limit for copy in by_limit)
    assert env.model.stats.get("discarded", 0) == 1


@cocotb.test()
async def backlog_storm(dut):
    env = TopEnv(dut, watchdog=400_000)
    await env.start()
    rng = env.rng
    forwarding = env.forwarding
    ports = env.geometry.num_ports
    everyone = (1 << ports) - 1
    scheduled_src = 0
    scheduled_dst = ports - 1
    scheduled_queue = queue_of(scheduled_dst, SCHEDULED)
    await apply_settings(env, settings_with(env, shared_size=env.geometry.num_pages - 512 - 128,
                                            reservations={scheduled_queue: 128}))
    env.scheduler.enabled = True

    # Short broadcast frames from every port at once, far beyond one enqueue per cycle
    env.log.info("broadcast storm of one-cell frames on %d ports with a scheduled stream alongside", ports)
    scheduled = []
    for round_number in range(60):
        for src in range(ports):
            env.send(forwarding.frame(src, everyone, rng.randint(1, CELL_BYTES), class_id=rng.randrange(6)))
        if round_number % 3 == 0:
            spec = forwarding.unicast(scheduled_src, scheduled_dst, rng.randint(65, 256), class_id=SCHEDULED)
            scheduled.append(spec)
            env.send(spec)
    await env.drain(limit=150_000)

    # The backlog hovers at its mark once copies are refused, so the model sees most refusals only as open
    by_backlog = refused(env, "backlog")
    dropped = env.model.stats.get("copies_refused_either", 0)
    streams = {spec.stream for spec in scheduled}
    sent = [d for d in env.model.deliveries if d.copy.frame.user.stream in streams]
    env.log.info("backlog refusals: %d for sure, %d copies with an open decision not sent; scheduled %d of %d sent",
                 len(by_backlog), dropped, len(sent), len(scheduled))
    assert len(sent) == len(scheduled), "scheduled frames lost in the storm"
    assert all(copy.class_id != SCHEDULED for copy in by_backlog)

    # Counter totals after the counters have caught up
    await env.cycles(512)
    drops = 0
    for queue in range(env.geometry.num_queues):
        drops += await read_counter(env, "DROP_BACKLOG", queue)
    env.log.info("DROP_BACKLOG over all queues: %d", drops)
    assert drops > 0, "no best-effort copy refused for backlog"
    assert len(by_backlog) <= drops <= len(by_backlog) + dropped
    await check_idle_accounts(env)


@cocotb.test()
async def refused_cut_through_stored_cells(dut):
    env = TopEnv(dut, watchdog=200_000)
    await env.start()
    forwarding = env.forwarding
    port = 0
    filler_src = 1
    cut_src = 2
    class_id = 3
    queue = queue_of(port, class_id)
    fillers = 96
    cells = 12

    # Best effort with alpha 1 in a pool of 200, so the queue takes cells while Q < 100
    await apply_settings(env, settings_with(env, shared_size=200))
    env.scheduler.enabled = True
    hold_ports(env, [port])
    env.log.info("%d one-cell frames from port %d to queue %d", fillers, filler_src, queue)
    await send_all(env, [forwarding.unicast(filler_src, port, CELL_BYTES, class_id=class_id, color=GREEN)
                         for _ in range(fillers)])

    # The lone copy is refused partway, and no copy is left to admit the rest. Give the source one cell of beats
    # every 128 cycles, so that the shared use in each compare has settled since the cell before and the model
    # decides every cell exactly.
    env.sources[cut_src].set_pause_generator(itertools.cycle([False] * BEATS_PER_CELL + [True] * 120))
    env.log.info("cut-through frame of %d cells from port %d to queue %d alone", cells, cut_src, queue)
    spec = forwarding.unicast(cut_src, port, cells * CELL_BYTES - 5, class_id=class_id, color=GREEN,
                              cut_through=True)
    await send_all(env, [spec], limit=20_000)
    env.sources[cut_src].clear_pause_generator()
    await env.cycles(200)
    copies = [copy for copy in refused(env) if copy.frame.user.stream == spec.stream]
    env.log.info("model: %s", env.model.frame_story(spec.stream))
    if len(copies) != 1 or not copies[0].frame.cut_through:
        env.fail(f"cut-through copy not refused partway for sure: {[copy.describe() for copy in copies]}")
    refused_cell = copies[0].refused_cell
    stored = fillers + refused_cell
    env.log.info("copy refused at cell %d, %d cells stored in all", refused_cell, stored)

    # The copy pays for the cells that were stored, and no more
    await check_accounts(env, queues=[queue])
    depth = await register(env, "DEPTH", queue)
    shared = await register(env, "SHARED_USE") & 0xFFFF
    uncharged = await register(env, "UNCHARGED_PAGES") & 0xFFFF
    allocated = env.allocated_pages()
    band = env.model.depth(queue)
    env.log.info("copy queued: DEPTH %d, SHARED_USE %d, UNCHARGED_PAGES %d, %d pages allocated, model DEPTH %d to %d",
                 depth, shared, uncharged, allocated, band.low, band.high)
    assert band.low == band.high == stored, f"model DEPTH {band.low} to {band.high}, {stored} cells stored"
    assert allocated == stored, f"{allocated} pages allocated for {stored} admitted cells"
    assert depth == stored, f"DEPTH {depth} with {stored} cells stored"
    assert shared == stored, f"SHARED_USE {shared} with {stored} cells stored"
    assert uncharged == 0, f"UNCHARGED_PAGES {uncharged} with every stored page charged"

    # The copy leaves cut short, and every account returns to zero
    hold_ports(env, [])
    await env.drain(limit=60_000)
    await check_idle_accounts(env)
    sent = [d for d in env.model.deliveries if d.copy is copies[0]]
    assert sent and sent[0].abort and sent[0].length == refused_cell * CELL_BYTES, "refused copy not sent cut short"
    env.log.info("refused copy sent with %d bytes and abort", sent[0].length)


@pytest.mark.parametrize("which", ["small"])
def test_top_red_frames(which):
    run_top(which, __file__, "red_frames")


@pytest.mark.parametrize("which", ["small"])
def test_top_yellow_frames(which):
    run_top(which, __file__, "yellow_frames")


@pytest.mark.parametrize("which", ["small"])
def test_top_ingress_limit(which):
    run_top(which, __file__, "ingress_limit")


@pytest.mark.parametrize("which", ["small"])
def test_top_cut_through_refusal(which):
    run_top(which, __file__, "cut_through_refusal")


@pytest.mark.parametrize("which", ["small"])
def test_top_charges_returned(which):
    run_top(which, __file__, "charges_returned")


@pytest.mark.parametrize("which", ["small"])
def test_top_discard_mid_frame(which):
    run_top(which, __file__, "discard_mid_frame")


@pytest.mark.parametrize("which", ["small"])
def test_top_backlog_storm(which):
    run_top(which, __file__, "backlog_storm")


@pytest.mark.parametrize("which", ["small"])
def test_top_refused_cut_through_stored_cells(which):
    run_top(which, __file__, "refused_cut_through_stored_cells")
