# Reclaim share of link slots under full walker load

import sys
from pathlib import Path

import cocotb
import pytest

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

from model.geometry import CELL_BYTES, LINK_KINDS, cells_of  # noqa: E402
from tb.admission import check_idle_accounts, hold_ports, register, registers  # noqa: E402
from tb.bench import run_top  # noqa: E402
from tb.review_env import FINISH_MARGIN, ReviewEnv  # noqa: E402

RECLAIM_SHARE = 4
LINK_READ_LATENCY = 2
FRAME_CELLS = 200
FRAMES_PER_PAIR = 3
CLASS_ID = 2
BUSY_MARGIN = 16
WINDOW_SHARES = 16
FULL_RATE = 1 / 8
LOAD_SHARE = 0.8

# One chain at a time can issue its next read only after the previous one returns, so the slowest reclaim that keeps
# its share frees one page in RECLAIM_SHARE cycles plus that turn-around
GUARANTEED_RATE = 1 / (RECLAIM_SHARE + LINK_READ_LATENCY + 1)


def released_at(env, frames):
    """Cycle by which each multicast frame whose copies have both left has been handed to reclaim, with its pages."""
    by_frame = {}
    for delivery in env.model.deliveries:
        if id(delivery.copy.frame) in frames:
            by_frame.setdefault(id(delivery.copy.frame), []).append(delivery)
    releases = []
    for deliveries in by_frame.values():
        if len(deliveries) == len(deliveries[0].copy.frame.copies):
            last = max(delivery.last_cycle for delivery in deliveries)
            releases.append((last + FINISH_MARGIN, cells_of(len(deliveries[0].copy.expected))))
    return sorted(releases)


@cocotb.test()
async def reclaim_share_under_walker_load(dut):
    env = ReviewEnv(dut, watchdog=400_000)
    await env.start()
    geometry = env.geometry
    ports = geometry.num_ports
    reclaim_source = ports

    # Commit the reclaim share
    await register(env, "RECLAIM_SHARE", value=RECLAIM_SHARE)
    status = await registers(env).commit()
    active = await register(env, "ACTIVE_RECLAIM_SHARE")
    env.log.info("RECLAIM_SHARE %d committed, COMMIT_STATUS 0x%08x, active %d", RECLAIM_SHARE, status, active)
    if active != RECLAIM_SHARE:
        env.fail(f"ACTIVE_RECLAIM_SHARE reads {active} after committing {RECLAIM_SHARE}")

    # Pairs of ports read the same long frames side by side, so neither walker is lone and every frame goes whole
    # to reclaim when the later copy ends
    env.scheduler.enabled = True
    hold_ports(env, range(ports))
    pairs = [(port, port + 1) for port in range(0, ports - 1, 2)]
    frames = set()
    for number, (first, second) in enumerate(pairs):
        src = (second + 1 + number) % ports
        for _ in range(FRAMES_PER_PAIR):
            spec = env.forwarding.frame(src, 1 << first | 1 << second, FRAME_CELLS * CELL_BYTES - 3,
                                        class_id=CLASS_ID)
            env.send(spec)
    env.log.info("queueing %d frames of %d cells on %d port pairs", FRAMES_PER_PAIR * len(pairs), FRAME_CELLS,
                 len(pairs))
    await env.wait_for(env.sources_idle, 200_000, "frames queued")
    await env.cycles(400)
    for queue in env.model.queues:
        for copies in queue.values():
            frames.update(id(copy.frame) for copy in copies)

    # Every port released in one cycle, egress ready throughout
    frees_before = len(env.pages.free_log)
    reads_before = len(env.pages.read_log)
    counters_before = env.counters()
    start = env.cycle()
    hold_ports(env, [])
    await env.wait_for(lambda: all(not any(queue.values()) for queue in env.model.queues)
                       and not any(env.model.grants), 200_000, "every copy sent", step=64)
    end = env.cycle()
    await env.cycles(4000)
    counters_after = env.counters()

    # Walker load
    span = end - start
    reads = [0] * ports
    for cycle, port, _ in env.pages.read_log[reads_before:]:
        if cycle < end:
            reads[port] += 1
    rates = [count / span for count in reads]
    env.log.info("walker reads per cycle over %d cycles: %s (full rate %.3f)", span,
                 " ".join(f"{rate:.3f}" for rate in rates), FULL_RATE)
    slow = [port for port, rate in enumerate(rates) if any(port in pair for pair in pairs)
            and rate < LOAD_SHARE * FULL_RATE]
    if slow:
        env.fail(f"walkers of ports {slow} read below {LOAD_SHARE:.0%} of the full rate, so the load was not reached")

    # Cycles in which reclaim surely had pages to free. A frame counts as handed over at its latest, so released
    # pages less every reclaim free so far is a lower bound of its backlog.
    frees = [cycle for cycle, source, _ in env.pages.free_log[frees_before:] if source == reclaim_source]
    walker_frees = [cycle for cycle, source, _ in env.pages.free_log[frees_before:] if source != reclaim_source]
    releases = released_at(env, frames)
    env.log.info("%d frames handed to reclaim, %d pages, %d reclaim frees and %d walker frees after the release",
                 len(releases), sum(pages for _, pages in releases), len(frees), len(walker_frees))
    if walker_frees:
        env.fail(f"walkers freed {len(walker_frees)} pages, so some frames did not go whole to reclaim")
    busy_cycles = 0
    busy_frees = 0
    windows = []
    window = WINDOW_SHARES * RECLAIM_SHARE
    released = 0
    freed_total = 0
    release_index = 0
    free_index = 0
    run_frees = []
    for cycle in range(start, env.cycle()):
        while release_index < len(releases) and releases[release_index][0] <= cycle:
            released += releases[release_index][1]
            release_index += 1
        freed = 0
        while free_index < len(frees) and frees[free_index] == cycle:
            freed += 1
            free_index += 1
        busy = released - freed_total - freed >= BUSY_MARGIN
        freed_total += freed
        if not busy:
            run_frees = []
            continue
        busy_cycles += 1
        busy_frees += freed
        run_frees.append(freed)
        if len(run_frees) == window:
            windows.append(sum(run_frees))
            run_frees = []

    if not busy_cycles or not windows:
        env.fail(f"reclaim never had a backlog of {BUSY_MARGIN} pages for a window of {window} cycles, so the "
                 f"share was not measured")
    rate = busy_frees / busy_cycles
    least = min(windows)
    need = int(window * GUARANTEED_RATE) - 1
    links = {kind: counters_after["links"][kind] - counters_before["links"][kind] for kind in LINK_KINDS}
    measured = counters_after["cycles"] - counters_before["cycles"]
    env.log.info("link accesses per cycle by kind over %d cycles: %s", measured,
                 ", ".join(f"{kind} {count / measured:.3f}" for kind, count in links.items()))
    env.log.info("reclaim frees per cycle with a backlog: %.3f over %d cycles (share 1/%d = %.3f, with the read "
                 "turn-around %.3f); fewest in a window of %d cycles: %d, need %d", rate, busy_cycles,
                 RECLAIM_SHARE, 1 / RECLAIM_SHARE, GUARANTEED_RATE, window, least, need)
    if rate < GUARANTEED_RATE:
        env.fail(f"reclaim freed {rate:.3f} pages per cycle with a backlog, below its guaranteed {GUARANTEED_RATE:.3f}")
    if least < need:
        env.fail(f"reclaim freed {least} pages in a window of {window} cycles with a backlog, below {need}")

    # Quiet totals
    await env.drain(limit=100_000)
    await check_idle_accounts(env)
    env.log.info("reclaim share: %s", env.model.stats)


@pytest.mark.parametrize("which", ["small"])
def test_top_reclaim_share(which):
    run_top(which, __file__, "reclaim_share_under_walker_load")
