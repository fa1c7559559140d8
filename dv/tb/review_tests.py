# Directed tests of the design-review cases

import sys
from pathlib import Path

import cocotb

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

from model.geometry import CELL_BYTES  # noqa: E402
from tb.review_env import FINISH_MARGIN, LinkMemory, ReviewEnv, walker_free_bounds  # noqa: E402
from tb.traffic import Background  # noqa: E402

SLOW_READY = 0.12
CLOSE_READ = 16
FINISH_SPREAD = 3


def round_deliveries(env, port, src, streams, start):
    """Deliveries on a port of this round's frames. Stream IDs repeat, so earlier rounds are left out by index."""
    return [delivery for delivery in env.model.deliveries[start:]
            if delivery.copy.port == port and delivery.copy.frame.src == src
            and delivery.copy.frame.user.stream in streams]


def delivered_on(env, port, src, streams, start):
    return len(round_deliveries(env, port, src, streams, start))


@cocotb.test()
async def staggered_multicast(dut):
    env = ReviewEnv(dut, watchdog=250_000)
    await env.start()
    ports = env.geometry.num_ports
    rng = env.rng
    forwarding = env.forwarding
    scheduler = env.scheduler
    scheduler.enabled = True

    # Walks handed out, and slow-port grants by variant
    walks = []
    env.pages.walk_listeners.append(walks.append)
    totals = {"late": [0, 0], "early": [0, 0], "together": [0, 0]}
    slow_reuse = 0

    variants = ["late", "early", "together", "late", "early", "late"]
    for round_number, variant in enumerate(variants):
        slow = round_number % ports
        fast = (slow + 1 + round_number % (ports - 1)) % ports
        if fast == slow:
            fast = (slow + 1) % ports
        src = (slow + 3) % ports
        class_id = rng.randrange(8)
        frames = 3
        env.log.info("round %d, %s: multicast of 6 to 20 cells from port %d to slow port %d and fast port %d, "
                     "class %d", round_number, variant, src, slow, fast, class_id)

        # Queue the multicast frames with both destinations held
        scheduler.hold([slow, fast])
        specs = [forwarding.frame(src, 1 << slow | 1 << fast, rng.randint(6 * CELL_BYTES - 40, 20 * CELL_BYTES),
                                  class_id=class_id) for _ in range(frames)]
        streams = {spec.stream for spec in specs}
        deliveries_mark = len(env.model.deliveries)
        for spec in specs:
            env.send(spec)
        await env.wait_for(env.sources_idle, 20_000, "multicast frames sent")
        await env.cycles(100)

        # Short frames from the other ports to every port but the slow one, for the whole round
        others = [port for port in range(ports) if port != src]
        background = Background(env, others, [port for port in range(ports) if port != slow])
        background.start()
        mark = len(walks)
        frees_before = list(env.pages.frees_by_source)
        round_start = env.cycle()
        env.set_backpressure(SLOW_READY, [slow])

        if variant == "late":
            # Fast copies finish first, so the slow walker is the only copy left at each grant
            scheduler.release([fast])
            await env.wait_delivered(lambda: delivered_on(env, fast, src, streams, deliveries_mark), frames, 40_000,
                                     "fast copies sent")
            await env.cycles(FINISH_MARGIN + 8)
            scheduler.release([slow])
        elif variant == "early":
            # The slow walker starts first, and the fast copy overtakes it
            scheduler.release([slow])
            await env.wait_for(lambda: any(w.port == slow and w.stream in streams for w in walks[mark:]), 20_000,
                               "first slow grant")
            scheduler.release([fast])
        else:
            scheduler.release([slow, fast])
        await env.wait_delivered(lambda: delivered_on(env, slow, src, streams, deliveries_mark), frames, 120_000,
                                 "slow copies sent")
        background.stop()
        env.set_backpressure(1.0, [slow])

        await env.drain(limit=60_000)

        # Pages freed by each walker against the lone rule at its grants
        bounds = walker_free_bounds(env, round_start)
        frees = [now - before for now, before in zip(env.pages.frees_by_source, frees_before)]
        slow_grants = [d.grant.cycle for d in round_deliveries(env, slow, src, streams, deliveries_mark)]
        fast_done = [d.last_cycle for d in round_deliveries(env, fast, src, streams, deliveries_mark)]
        lone = sum(1 for grant, done in zip(slow_grants, fast_done) if done + FINISH_MARGIN < grant)
        shared = sum(1 for grant, done in zip(slow_grants, fast_done) if done >= grant)
        totals[variant][0] += lone
        totals[variant][1] += shared
        reused = sum(1 for _, source, _, cycle in env.pages.reuse_pages if source == slow and cycle >= round_start)
        slow_reuse += reused
        env.log.info("round %d: slow grants lone %d shared %d, walker frees %s within %s, %d pages freed by the "
                     "slow walker taken again while it sent, %d background frames", round_number, lone, shared,
                     frees[:ports], bounds, reused, background.sent)
        if variant == "late" and lone != frames:
            env.fail(f"round {round_number}: {frames - lone} of {frames} slow grants came before the fast copy "
                     f"had finished")
        for port in range(ports):
            low, high = bounds[port]
            if not low <= frees[port] <= high:
                env.fail(f"round {round_number}: walker {port} freed {frees[port]} pages, its lone grants "
                         f"cover {low} to {high} pages after their heads")

    reuse = env.pages.reuse
    env.log.info("slow grants by variant [lone, shared]: %s", totals)
    env.report_pages("staggered multicast")
    assert totals["early"][1] > 0, "no shared slow grant in the early rounds"
    assert slow_reuse > 0, "no page freed by a slow lone walker was taken again while it still sent"
    assert reuse["reclaim"] > 0, "no page freed by reclaim was taken again at once"


@cocotb.test()
async def cut_through_close_walker(dut):
    env = ReviewEnv(dut, watchdog=200_000)
    await env.start()
    ports = env.geometry.num_ports
    rng = env.rng
    forwarding = env.forwarding
    scheduler = env.scheduler
    scheduler.enabled = True

    # Two slow cut-through writers, one unicast and one multicast, on egress ports nothing else uses
    writers = {0: 1 << 2, 1: 1 << 3 | 1 << 4}
    cut_ports = [2, 3, 4]
    loaders = [port for port in range(ports) if port not in writers]
    loader_targets = [port for port in range(ports) if port not in cut_ports]
    bound_grants = []
    scheduler.listeners.append(lambda grant: grant.port in cut_ports and grant.bound and bound_grants.append(grant))
    gaps_mark = 0

    for round_number, share in enumerate([0.25, 0.5, 0.85]):
        env.log.info("round %d: cut-through writers at %.2f of the beats, the other ports loading the write "
                     "pipeline at full rate", round_number, share)
        env.set_ingress_gaps(share, list(writers))
        for number in range(4):
            for src, port_map in writers.items():
                env.send(forwarding.frame(src, port_map, rng.randint(6 * CELL_BYTES - 40, 40 * CELL_BYTES),
                                          class_id=rng.randrange(8), cut_through=True))
        loader = Background(env, loaders, loader_targets, lengths=(256, 1500))
        loader.start()
        await env.wait_for(lambda: all(env.sources[src].idle() for src in writers), 60_000, "cut-through frames sent")
        loader.stop()
        await env.drain(limit=60_000)

        # Closest walker read behind the data write of the same page, per cut-through port
        gaps = env.pages.read_gaps[gaps_mark:]
        gaps_mark = len(env.pages.read_gaps)
        closest = {port: min((gap for reader, gap, _ in gaps if reader == port), default=None) for port in cut_ports}
        env.log.info("round %d: %d grants with the bound flag so far, closest read after write per port %s, "
                     "%d loader frames", round_number, len(bound_grants), closest, loader.sent)
        if any(gap is None or gap > CLOSE_READ for gap in closest.values()):
            env.fail(f"round {round_number}: a walker never came within {CLOSE_READ} cycles of the writer: "
                     f"{closest}")

    stats = env.model.stats
    env.log.info("cut-through: %d frames, %d copies sent, %d grants with the bound flag", stats["cut_through_frames"],
                 stats["delivered"], len(bound_grants))
    env.report_pages("cut-through close walker")
    assert len(bound_grants) >= 3 * 4 * 3 // 2, f"only {len(bound_grants)} grants saw the writer active"


def finish_spreads(env, streams):
    """Per frame, the cycles from the first to the last copy's last beat, and the copies ending at most one cycle
    after the previous one."""
    ends = {}
    for delivery in env.model.deliveries:
        if delivery.copy.frame.user.stream in streams:
            ends.setdefault(id(delivery.copy.frame), []).append(delivery.last_cycle)
    spreads = []
    for cycles in ends.values():
        cycles.sort()
        close = sum(1 for before, after in zip(cycles, cycles[1:]) if after - before <= 1)
        spreads.append((cycles[-1] - cycles[0], close, len(cycles)))
    return spreads


@cocotb.test()
async def broadcast_back_to_back(dut):
    env = ReviewEnv(dut, watchdog=200_000)
    await env.start()
    ports = env.geometry.num_ports
    rng = env.rng
    forwarding = env.forwarding
    scheduler = env.scheduler
    everyone = (1 << ports) - 1

    # Equal-length store-and-forward broadcast queued on every port, then every port released in one cycle
    for length, frames in [(64, 32), (65, 24), (128, 24)]:
        class_id = rng.randrange(8)
        scheduler.enabled = False
        specs = [forwarding.frame(number % ports, everyone, length, class_id=class_id) for number in range(frames)]
        for spec in specs:
            env.send(spec)
        await env.wait_for(env.sources_idle, 20_000, "broadcast frames sent")
        await env.cycles(100)
        grants = []
        scheduler.listeners = [grants.append]
        scheduler.enabled = True
        await env.drain(limit=60_000)

        first = sorted(grant.cycle for grant in grants)[:ports]
        spreads = finish_spreads(env, {spec.stream for spec in specs})
        close = sum(pairs for _, pairs, _ in spreads)
        env.log.info("%d broadcast frames of %d bytes: first grants at %s, %d copies ending within a cycle of the "
                     "copy before, spread of the last beats per frame %s", frames, length, first, close,
                     [spread for spread, _, _ in spreads])
        assert all(copies == ports for _, _, copies in spreads), "a broadcast frame missed a port"
        assert first == list(range(first[0], first[0] + ports)), f"first grants not on consecutive cycles: {first}"
        assert spreads[0][0] < FINISH_SPREAD * ports, f"copies of the first frame ended {spreads[0][0]} cycles apart"

    # Cut-through broadcast granted at once, so every walker waits on the writer and ends with it
    env.log.info("cut-through broadcast behind slow writers, half of the frames ended by the error bit")
    scheduler.listeners = []
    scheduler.enabled = True
    env.set_ingress_gaps(0.5)
    specs = []
    for number in range(12):
        spec = forwarding.frame(number % ports, everyone, rng.randint(130, 700), class_id=rng.randrange(8),
                                cut_through=True)
        spec.error = number % 2 == 1
        specs.append(spec)
        env.send(spec)
        await env.wait_for(env.sources_idle, 20_000, "cut-through broadcast frame sent")
    await env.drain(limit=60_000)
    env.set_ingress_gaps(1.0)
    spreads = finish_spreads(env, {spec.stream for spec in specs})
    close = sum(pairs for _, pairs, _ in spreads)
    env.log.info("cut-through broadcast: %d copies ending within a cycle of the copy before, spread of the last "
                 "beats per frame %s", close, [spread for spread, _, _ in spreads])
    env.report_pages("broadcast back to back")
    assert env.model.stats.get("delivered_aborted", 0) >= 6 * ports, "aborted broadcast copies missing"
    assert close >= len(specs), f"only {close} cut-through copies ended within a cycle of another copy"


@cocotb.test()
async def link_error_walker(dut):
    env = ReviewEnv(dut, watchdog=200_000)
    await env.start()
    ports = env.geometry.num_ports
    rng = env.rng
    forwarding = env.forwarding
    scheduler = env.scheduler
    index_bits = (env.geometry.pages_per_bank - 1).bit_length()
    link = LinkMemory(env)
    scheduler.enabled = True

    broken_copies = 0
    reuse_mark = 0
    for variant in ("lone", "shared"):
        # Start from a fresh bump region, where no free writes the free lists
        await env.core_reset()
        src, first = 1, 4
        destinations = [first] if variant == "lone" else [first, first + 1]
        scheduler.hold(destinations)
        cells = 10
        spec = forwarding.frame(src, sum(1 << port for port in destinations), cells * CELL_BYTES - 21, class_id=3)
        before = link.snapshot()
        mark = len(env.pages.alloc_log)
        env.send(spec)
        await env.wait_for(env.sources_idle, 5_000, "frame sent")
        await env.cycles(100)

        # The frame's pages, whose link entries must be among those written, next to null links of cached pages.
        # Only the first frame shows this, because later ones write the same chain into the same entries again.
        pages = [page for _, page in env.pages.alloc_log[mark:]]
        after = link.snapshot()
        changed = {(bank, index) for bank in range(len(before)) for index in range(len(before[bank]))
                   if before[bank][index] != after[bank][index]}
        entries = [(page >> index_bits, page & ((1 << index_bits) - 1)) for page in pages]
        env.log.info("%s: frame of %d cells in pages %s, %d link entries written", variant, cells,
                     [hex(page) for page in pages], len(changed))
        if len(pages) != cells or (variant == "lone" and not set(entries[:-1]) <= changed):
            env.fail(f"{variant}: link entries written {sorted(changed)} do not match the frame's pages {entries}")

        # Two bits flipped in the link entry of the fourth cell, then the walkers let go
        broken = 3
        bank, index = entries[broken]
        link.flip_two(bank, index)
        env.model.break_chain(spec.stream, broken + 1, len(destinations))
        env.log.info("%s: double-bit error injected in the link of page 0x%x (cell %d), slow walkers on %s", variant,
                     pages[broken], broken, destinations)

        # Slow walkers with other frames taking freed pages at once, until the broken copies are out
        background = Background(env, [port for port in range(ports) if port != src],
                                [port for port in range(ports) if port not in destinations])
        background.start()
        env.set_backpressure(SLOW_READY, destinations)
        scheduler.release(destinations)
        await env.wait_for(lambda: env.model.stats.get("delivered_broken", 0) >= broken_copies + len(destinations),
                           20_000, "broken copies sent")
        broken_copies += len(destinations)
        reused = {page for page, source, _, _ in env.pages.reuse_pages[reuse_mark:]
                  if source in destinations and page in pages[1:]}
        reuse_mark = len(env.pages.reuse_pages)
        env.log.info("%s: pages of the broken frame taken by other frames while its copies were sent: %s", variant,
                     [hex(page) for page in sorted(reused)])
        if variant == "lone" and not reused:
            env.fail("no page that the lone walker freed was taken again before its copy ended")
        background.stop()
        env.set_backpressure(1.0, destinations)

        # Pages past the broken link stay allocated, and the broken link's own page may too
        low, high = cells - 1 - broken, cells - broken
        allocated = await env.drain_leaving(low, high, limit=60_000)

        # Later traffic over the same ports must be intact and leave the same pages behind
        for _ in range(12 * ports):
            sender = rng.randrange(ports)
            env.send(forwarding.frame(sender, forwarding.random_map(0.4), rng.randint(1, 1500),
                                      class_id=rng.randrange(8), cut_through=rng.random() < 0.3))
        await env.drain_leaving(allocated, allocated, limit=60_000)
        env.log.info("%s: %d broken copies sent, %d pages left for the sweep", variant,
                     env.model.stats.get("delivered_broken", 0), allocated)

    env.report_pages("link error walker")
