# Frame release around the writer's end, lone walkers cut by admission and head pages taken again

import itertools
import sys
from pathlib import Path

import cocotb
import pytest

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

from model import queue_of  # noqa: E402
from model.geometry import BEATS_PER_CELL, CELL_BYTES, cells_of  # noqa: E402
from model.mmu import FLUSH_EFFECT_CYCLES  # noqa: E402
from tb.admission import apply_settings, check_idle_accounts, hold_ports, register, settings_with  # noqa: E402
from tb.bench import run_top  # noqa: E402
from tb.errors import ErrorsEnv  # noqa: E402
from tb.flush import check_flushed, wait_flush, write_flush  # noqa: E402

# Flush write against the writer's last beat. The flush takes effect up to FLUSH_EFFECT_CYCLES after its write reaches
# the core, which is before the APB transfer completes, so the writes are spread that much wider than the cycles
# around the last beat that the removal must cover.
AROUND_END = 40
WRITE_OFFSETS = range(-AROUND_END - FLUSH_EFFECT_CYCLES, AROUND_END + FLUSH_EFFECT_CYCLES + 1)
REMOVAL_OFFSETS = range(-AROUND_END, AROUND_END + 1)
REMOVAL_GAPS_ALLOWED = 2
SWEEP_PASSES = 10
FLUSH_CELLS = 6
BEATS_KEPT = 4
LEAD_CYCLES = 48
QUIET_LIMIT = 4_000


class NonemptyWatch:
    """Cycle at which one queue's o_q_nonempty falls, sampled at every edge."""

    def __init__(self, env, queue):
        self.env = env
        self.queue = queue
        self.fell = None
        self.running = True
        cocotb.start_soon(self._run())

    async def _run(self):
        env = self.env
        was = False
        while self.running:
            await env.edge
            value = env.top.o_q_nonempty.value
            now = value.is_resolvable and bool(int(value) >> self.queue & 1)
            if was and not now and self.fell is None:
                self.fell = env.cycle()
            was = now


async def at_cycle(env, cycle):
    await env.cycles(cycle - env.cycle())


async def timed_flush(env, queue, cycle):
    await at_cycle(env, cycle)
    return await write_flush(env, queue)


async def timed_resume(env, source, cycle):
    await at_cycle(env, cycle)
    source.pause = False
    return env.cycle()


async def wait_free(env, limit=QUIET_LIMIT):
    """Wait until every page is free, and return the pages still allocated at the limit."""
    pages = env.geometry.num_pages
    waited = 0
    while env.free_count() != pages and waited < limit:
        await env.cycles(16)
        waited += 16
    return pages - env.free_count()


@cocotb.test()
async def flush_around_writer_end(dut):
    env = ErrorsEnv(dut, watchdog=1_500_000)
    await env.start()
    src, dest, class_id = 0, 1, 3
    queue = queue_of(dest, class_id)
    source = env.sources[src]
    beats = FLUSH_CELLS * BEATS_PER_CELL
    length = FLUSH_CELLS * CELL_BYTES - 3
    env.scheduler.enabled = True

    # Send one frame through the same ports
    env.send(env.forwarding.frame(src, 1 << dest, length, class_id=class_id, cut_through=True))
    await env.drain(limit=20_000)
    hold_ports(env, [dest])

    ends = {}
    env.model.frame_listeners.append(lambda frame: ends.setdefault(frame.user.stream, env.cycle()))
    hits = {}
    removal_offsets = []
    write_delay = 20
    resume_delay = 1
    flushed = 0
    env.log.info("flush of the only copy of a %d-cell cut-through frame on queue %d, written %d to %d cycles from "
                 "the frame's last beat", FLUSH_CELLS, queue, WRITE_OFFSETS[0], WRITE_OFFSETS[-1])

    lags = []
    for attempt in range(SWEEP_PASSES):
        # Aim at offsets not yet hit
        missing = [offset for offset in WRITE_OFFSETS if offset not in hits]
        unseen = [offset for offset in REMOVAL_OFFSETS if offset not in removal_offsets]
        choices = sorted(set(lags)) or [0]
        targets = missing + [offset + choices[(attempt + number) % len(choices)] for number, offset in enumerate(unseen)]
        targets = list(dict.fromkeys(targets))
        if not targets:
            break
        env.log.info("pass %d: %d write offsets and %d removal offsets still to hit", attempt,
                     len(missing), len(unseen))
        for target in targets:
            # Queue the frame and keep its last beats back
            spec = env.forwarding.frame(src, 1 << dest, length, class_id=class_id, cut_through=True)
            env.send(spec)
            await env.wait_for(lambda: env.model.rx[src] is not None and env.model.rx[src].beats >= beats - BEATS_KEPT,
                               2_000, "frame held before its last beats", step=1)
            source.pause = True
            await env.cycles(8)
            frame = env.model.rx[src]
            if frame is None or not frame.cut_through:
                env.fail(f"frame of stream 0x{spec.stream:03x} not held as a cut-through frame")
            left = beats - frame.beats
            if left < 1:
                env.fail(f"frame of stream 0x{spec.stream:03x} ended before its source was paused")

            # Time the flush write against the last beats
            watch = NonemptyWatch(env, queue)
            base = env.cycle() + LEAD_CYCLES
            resume_at = base + write_delay - target - (left - 1) - resume_delay
            if resume_at < env.cycle() + 2:
                base += env.cycle() + 2 - resume_at
                resume_at = env.cycle() + 2
            writer = cocotb.start_soon(timed_flush(env, queue, base))
            resumer = cocotb.start_soon(timed_resume(env, source, resume_at))
            started, written = await writer
            resumed = await resumer
            await env.wait_for(lambda: spec.stream in ends, 2_000, "last beat taken", step=1)
            last = ends.pop(spec.stream)
            status = await wait_flush(env, queue)
            flushed += 1
            watch.running = False
            offset = written - last
            write_delay = written - base
            resume_delay = last - resumed - (left - 1)
            hits.setdefault(offset, 0)
            hits[offset] += 1
            if watch.fell is not None:
                removal_offsets.append(watch.fell - last)
                lags.append(written - watch.fell)
            if status["removed"] != 1:
                env.defer(f"write at {offset:+d} cycles from the last beat: flush removed {status['removed']} "
                          f"copies, expected the one held copy")

            # Check every page comes back
            await env.wait_for(env.sources_idle, 2_000, "ingress idle")
            left_over = await wait_free(env)
            env.catch_up()
            if left_over:
                pages = sorted(env.ledger.allocated)
                env.defer(f"write at {offset:+d} cycles from the last beat (removal at "
                          f"{'?' if watch.fell is None else watch.fell - last:+}): {left_over} pages still "
                          f"allocated {QUIET_LIMIT} cycles after the flush, {[hex(page) for page in pages[:8]]}")
                for page in pages:
                    env.ledger.leaked[page] = env.ledger.epoch
            env.log.info("write at %+d (target %+d), removal seen at %s from the last beat, %d pages left", offset,
                         target, "?" if watch.fell is None else f"{watch.fell - last:+d}", left_over)

    missing = [offset for offset in WRITE_OFFSETS if offset not in hits]
    env.log.info("%d flushes, write offsets hit %d of %d, removal offsets from %s to %s", flushed,
                 len(WRITE_OFFSETS) - len(missing), len(WRITE_OFFSETS), min(removal_offsets, default=None),
                 max(removal_offsets, default=None))
    if missing:
        env.fail(f"write offsets {missing} from the last beat never reached in {SWEEP_PASSES} passes")
    # A removal can wait a cycle behind another update of the frame, so a cycle or two may never show one
    unseen = [offset for offset in REMOVAL_OFFSETS if offset not in removal_offsets]
    env.log.info("removal never seen at %s cycles from the last beat", unseen)
    if len(unseen) > REMOVAL_GAPS_ALLOWED:
        env.fail(f"no removal seen at {unseen} cycles from the last beat")

    # Check totals, audit and sweep
    hold_ports(env, [])
    await env.drain(limit=40_000)
    leaked = len(env.ledger.leaked)
    await env.check_pages("after the flushes", leaked)
    await env.sweep("after the flushes")
    await env.check_pages("after the sweep", 0)
    await check_flushed(env, {queue: flushed})
    env.finish()


# Lone walker cut by admission
CUT_SHARED_SIZE = 64
CUT_CELLS = 60
CUT_CLASS = 2
CUT_VARIANTS = (("fast writer, slow reader", 1.0, 0.3), ("slow writer, fast reader", 0.3, 1.0),
                ("writer and reader at full rate", 1.0, 1.0))
REUSE_FRAMES = 80

# Two copies refused at different cells before their grants
REFUSED_SHARED_SIZE = 75
REFUSED_FILLERS = (25, 10)
REFUSED_CELLS = 40

# Head page of a frame released by its writer taken by a two-copy multicast frame
HEAD_A_CELLS = 24
HEAD_FINISH_MARGIN = 64
HEAD_REUSE_EACH = 3
HEAD_REUSE_ROUNDS = 200
HEAD_SPACERS = 8

# Largest LIGHT_SLEEP_IDLE, longer than any idle time of the head-page test
LIGHT_SLEEP_IDLE_MAX = 0xFFFF


def frame_pages(env, mark, count):
    """Pages allocated from an alloc log mark on, in allocation order, with only one frame written meanwhile."""
    return [page for _, page in env.pages.alloc_log[mark:mark + count]]


@cocotb.test()
async def refused_lone_walker(dut):
    env = ErrorsEnv(dut, watchdog=1_000_000)
    await env.start()
    ports = env.geometry.num_ports
    src, dest = 0, 1
    queue = queue_of(dest, CUT_CLASS)
    env.scheduler.enabled = True

    # Shrink the pool so the frame fills its own share
    await apply_settings(env, settings_with(env, shared_size=CUT_SHARED_SIZE))
    decisions = []
    env.model.decision_listeners.append(lambda copy, cell, verdict, cycle: copy.queue == queue
                                        and decisions.append((copy.frame.user.stream, cell, verdict.value, cycle)))
    leaked = 0
    freed_by_walker = set()
    walker_frees = 0

    for label, ingress_share, ready_share in CUT_VARIANTS:
        env.log.info("%s: cut-through frame of %d cells from port %d, only copy on queue %d, shared pool %d",
                     label, CUT_CELLS, src, queue, CUT_SHARED_SIZE)
        env.set_ingress_gaps(ingress_share, [src])
        env.set_backpressure(ready_share, [dest])
        spec = env.forwarding.frame(src, 1 << dest, CUT_CELLS * CELL_BYTES - 5, class_id=CUT_CLASS,
                                    cut_through=True)
        alloc_mark = len(env.pages.alloc_log)
        free_mark = len(env.pages.free_log)
        walk_mark = len(env.pages.walks)
        delivered_mark = len(env.model.deliveries)
        env.send(spec)
        await env.wait_for(lambda: len(env.model.deliveries) > delivered_mark and env.sources_idle(), 60_000,
                           "copy sent and frame taken")
        env.set_ingress_gaps(1.0, [src])
        env.set_backpressure(1.0, [dest])
        await env.drain_leaving(0, CUT_CELLS, limit=40_000)
        env.catch_up()

        # Check the grant and the cut
        delivery = env.model.deliveries[delivered_mark]
        walks = [walk for walk in env.pages.walks[walk_mark:] if walk.port == dest]
        sent = cells_of(delivery.length)
        refusals = [(cycle, cell) for stream, cell, verdict, cycle in decisions
                    if stream == spec.stream and verdict != "admit"]
        pages = frame_pages(env, alloc_mark, CUT_CELLS)
        frees = [(cycle, source, page) for cycle, source, page in env.pages.free_log[free_mark:]]
        by_walker = [page for _, source, page in frees if source == dest]
        left = [page for page in pages if page in env.ledger.allocated]
        env.log.info("%s: grant at cycle %s with the bound flag %s, first decision that may refuse at (cycle, cell) "
                     "%s, %d of %d cells sent "
                     "with abort %d, %d pages stored, %d freed by the walker, %d left allocated", label,
                     walks[0].cycle if walks else None, walks[0].bound if walks else None,
                     refusals[0] if refusals else None, sent, CUT_CELLS, delivery.abort, len(pages), len(by_walker),
                     len(left))
        if len(walks) != 1 or not walks[0].bound:
            env.fail(f"{label}: the copy was not granted while its writer was active")
        if not delivery.abort or not 1 < sent < CUT_CELLS:
            env.fail(f"{label}: the copy was not cut by admission after its first cell ({sent} cells sent)")
        if not refusals or refusals[0][0] < walks[0].cycle:
            env.fail(f"{label}: the first decision that may refuse, {refusals[:1]}, is not after the grant at cycle "
                     f"{walks[0].cycle}")
        if not by_walker:
            env.fail(f"{label}: the walker freed no page, so it was not lone at its grant")

        # Check which pages were freed and by whom
        if pages[0] in left:
            env.defer(f"{label}: head page 0x{pages[0]:x} still allocated after the release")
        read = set(pages[1:sent - 1])
        if read & set(left):
            env.defer(f"{label}: pages {sorted(hex(page) for page in read & set(left))} read by the lone walker "
                      f"are still allocated")
        if set(by_walker) - set(pages[1:sent]):
            env.defer(f"{label}: the walker freed pages it never read: "
                      f"{sorted(hex(page) for page in set(by_walker) - set(pages[1:sent]))}")
        for page in left:
            env.ledger.leaked[page] = env.ledger.epoch
        leaked += len(left)
        walker_frees += len(by_walker)
        freed_by_walker.update(by_walker)
        await env.check_pages(label, leaked)
        if await register(env, "DEPTH", queue):
            env.fail(f"{label}: DEPTH of queue {queue} not zero once the copy and its writer ended")

    # Reuse the freed pages with new traffic
    await apply_settings(env, settings_with(env, shared_size=env.geometry.shared_size))
    reuse_mark = len(env.pages.alloc_log)
    for _ in range(REUSE_FRAMES):
        sender = env.rng.randrange(ports)
        env.send(env.forwarding.frame(sender, env.forwarding.random_map(0.4), env.rng.randint(1, 1500),
                                      class_id=env.rng.randrange(8), cut_through=env.rng.random() < 0.4))
    await env.drain_leaving(leaked, leaked, limit=100_000)
    reused = {page for _, page in env.pages.alloc_log[reuse_mark:]} & freed_by_walker
    env.log.info("new traffic: %d frames, %d of the %d pages freed by the lone walkers taken again", REUSE_FRAMES,
                 len(reused), len(freed_by_walker))
    if not reused:
        env.fail("no page freed by a lone walker was taken by the new traffic")
    await env.check_pages("after the new traffic", leaked)

    # Sweep the pages left behind
    await env.sweep("pages behind the cut walkers")
    await env.check_pages("after the sweep", 0)
    env.log.info("refused lone walkers: %d pages freed by the walkers, %d left for the sweep, %s", walker_frees,
                 leaked, env.model.stats)
    env.finish()


@cocotb.test()
async def refused_copy_granted_last(dut):
    env = ErrorsEnv(dut, watchdog=400_000)
    await env.start()
    src, filler_src = 0, 3
    first, second = 1, 2
    first_queue = queue_of(first, CUT_CLASS)
    second_queue = queue_of(second, CUT_CLASS)
    env.scheduler.enabled = True
    hold_ports(env, [first, second])

    # With S = 75 and alpha 1, queues holding 25 and 10 cells refuse the frame's copies at cells 5 and 10
    await apply_settings(env, settings_with(env, shared_size=REFUSED_SHARED_SIZE))
    for port, count in ((first, REFUSED_FILLERS[0]), (second, REFUSED_FILLERS[1])):
        for _ in range(count):
            env.send(env.forwarding.unicast(filler_src, port, CELL_BYTES, class_id=CUT_CLASS))
    await env.wait_for(env.sources_idle, 20_000, "one-cell frames sent")
    await env.cycles(200)

    # One cell every 128 cycles keeps each decision exact and the writer running long after both refusals
    env.log.info("cut-through frame of %d cells from port %d to ports %d and %d", REFUSED_CELLS, src, first, second)
    spec = env.forwarding.frame(src, 1 << first | 1 << second, REFUSED_CELLS * CELL_BYTES - 5, class_id=CUT_CLASS,
                                cut_through=True)
    alloc_mark = len(env.pages.alloc_log)
    free_mark = len(env.pages.free_log)
    walk_mark = len(env.pages.walks)
    env.sources[src].set_pause_generator(itertools.cycle([False] * BEATS_PER_CELL + [True] * 120))
    env.send(spec)

    def refused_copies():
        return {copy.port: copy for copy in env.model.refused if copy.frame.user.stream == spec.stream}

    await env.wait_for(lambda: len(refused_copies()) == 2, 20_000, "both copies refused")
    await env.cycles(64)
    cells = {port: copy.refused_cell for port, copy in refused_copies().items()}
    env.log.info("copies refused at cells %s", cells)
    if not 1 < cells[first] < cells[second]:
        env.fail(f"copies refused at cells {cells}, not first on port {first} and later on port {second}")
    frame = env.model.rx[src]
    if frame is None or frame.user.stream != spec.stream:
        env.fail("the writer ended before the copies were sent")

    # The copy refused later goes first, then the other one while the writer still runs
    ends = {}
    env.tx_listeners.append(lambda delivery: delivery.copy.frame is frame and ends.setdefault(delivery.copy.port,
                                                                                             delivery))
    for port, held in ((second, [first]), (first, [])):
        hold_ports(env, held)
        await env.wait_for(lambda: port in ends, 20_000, f"copy on port {port} sent")
        walks = [walk for walk in env.pages.walks[walk_mark:] if walk.port == port and walk.stream == spec.stream]
        delivery = ends[port]
        env.log.info("copy on port %d granted at cycle %s with the bound flag %s, %d bytes sent with abort %d", port,
                     walks[0].cycle if walks else None, walks[0].bound if walks else None, delivery.length,
                     delivery.abort)
        if len(walks) != 1 or not walks[0].bound or env.model.rx[src] is not frame:
            env.fail(f"the copy on port {port} was not granted and sent while the writer was active")
        if not delivery.abort or delivery.length != cells[port] * CELL_BYTES:
            env.fail(f"the copy on port {port} left with {delivery.length} bytes, abort {int(delivery.abort)}")

    # The frame is released whole once the writer ends, so no walker frees a page and every page returns
    await env.wait_for(env.sources_idle, 20_000, "rest of the frame taken")
    env.sources[src].clear_pause_generator()
    left = await wait_free(env)
    env.catch_up()
    pages = {page for _, page in env.pages.alloc_log[alloc_mark:]}
    by_walker = [page for _, source, page in env.pages.free_log[free_mark:] if source in (first, second)
                 and page in pages]
    env.log.info("%d pages stored for the frame, %d freed by walkers, %d still allocated", len(pages),
                 len(by_walker), left)
    if by_walker:
        env.defer(f"walkers of copies cut by admission freed pages {sorted(hex(page) for page in by_walker)}")
    await env.check_pages("frame with both copies refused", 0)
    await check_idle_accounts(env)
    env.finish()


def gap_frame(env, src, port_map, cells, bad_cell, class_id):
    """Cut-through frame with a tkeep hole in a full beat of one cell, which aborts every copy there."""
    length = cells * CELL_BYTES - 7
    keep = [1] * length
    beat = bad_cell * BEATS_PER_CELL + env.rng.randrange(BEATS_PER_CELL)
    keep[beat * 8 + env.rng.randrange(8)] = 0
    return env.forwarding.frame(src, port_map, length, class_id=class_id, cut_through=True, keep=keep)


@cocotb.test()
async def head_page_reuse(dut):
    env = ErrorsEnv(dut, watchdog=1_500_000)
    await env.start()

    # Keep the banks out of light sleep. A write to a sleeping bank waits for its wake, and with
    # light sleep between the pairs frame B was never seen to take frame A's head page.
    await env.setting("LIGHT_SLEEP_IDLE", LIGHT_SLEEP_IDLE_MAX)
    ports = env.geometry.num_ports
    env.scheduler.enabled = True
    ends = {}
    env.model.frame_listeners.append(lambda frame: ends.setdefault(frame.user.stream, env.cycle()))
    counts = {"pairs": 0, "writer_end": 0, "reused": 0}
    kinds = {(lone, staggered): 0 for lone in (False, True) for staggered in (False, True)}
    number = 0
    spacer_count = 0

    while min(kinds.values()) < HEAD_REUSE_EACH and number < HEAD_REUSE_ROUNDS:
        lone = number % 2 == 0
        staggered = number // 2 % 2 == 1
        number += 1
        src = number % ports
        first, second, third = [(src + step) % ports for step in (1, 2, 3)]

        # Send A, aborted at cell 2
        mark = len(env.pages.alloc_log)
        port_map = 1 << first if lone else 1 << first | 1 << second
        frame_a = gap_frame(env, src, port_map, HEAD_A_CELLS, 2, class_id=number % 6)
        env.send(frame_a)
        await env.wait_for(lambda: frame_a.stream in ends and env.sources_idle(), 5_000, "frame A taken")
        end_a = ends.pop(frame_a.stream)
        if len(env.pages.alloc_log) == mark:
            env.fail(f"frame A of stream 0x{frame_a.stream:03x} stored no page")
        head_a = env.pages.alloc_log[mark][1]
        await env.wait_for(lambda: env.free_count() == env.geometry.num_pages and not any(env.model.grants),
                           5_000, "frame A released")
        copies_a = [d for d in env.model.deliveries[-4:] if d.copy.frame.user.stream == frame_a.stream]
        if copies_a and all(d.last_cycle + HEAD_FINISH_MARGIN < end_a for d in copies_a):
            counts["writer_end"] += 1

        # Send one-cell frames so that B's first page can be A's head page
        spacers = spacer_count
        for _ in range(spacers):
            env.send(env.forwarding.frame(src, 1 << first, CELL_BYTES - 9, class_id=number % 6))
        if spacers:
            await env.wait_for(lambda: env.sources_idle() and env.model.idle()
                               and env.free_count() == env.geometry.num_pages, 5_000, "spacer frames sent")

        # Send B, released by the later finish
        mark = len(env.pages.alloc_log)
        walk_mark = len(env.pages.walks)
        if staggered:
            hold_ports(env, [third])
        frame_b = env.forwarding.frame(src, 1 << first | 1 << third, env.rng.randint(2, 6) * CELL_BYTES - 11,
                                       class_id=number % 6)
        env.send(frame_b)
        await env.wait_for(lambda: frame_b.stream in ends, 5_000, "frame B taken")
        ends.pop(frame_b.stream)
        head_b = env.pages.alloc_log[mark][1]
        if staggered:
            await env.wait_for(lambda: any(d.copy.frame.user.stream == frame_b.stream
                                           for d in env.model.deliveries[-2:]), 5_000, "first copy of B sent")
            await env.cycles(HEAD_FINISH_MARGIN)
            hold_ports(env, [])
        await env.wait_for(lambda: env.free_count() == env.geometry.num_pages and not any(env.model.grants)
                           and env.model.idle(), 10_000, "frame B released")
        heads = {walk.head for walk in env.pages.walks[walk_mark:] if walk.stream == frame_b.stream}
        if heads != {head_b}:
            env.fail(f"walks of frame B show head pages {[hex(head) for head in heads]}, allocated 0x{head_b:x}")
        counts["pairs"] += 1
        if head_b == head_a:
            counts["reused"] += 1
            kinds[lone, staggered] += 1
            counts.setdefault(f"spacers_{spacers}", 0)
            counts[f"spacers_{spacers}"] += 1
        elif number % 4 == 0:
            # Keep a spacer count that brings A's head page to B, and try the next one otherwise
            spacer_count = (spacer_count + 1) % HEAD_SPACERS

    env.log.info("head pages: %s after %d pairs, taken again by (lone A, staggered B) %s", counts, number,
                 {f"{int(lone)}{int(staggered)}": count for (lone, staggered), count in kinds.items()})
    await env.drain(limit=20_000)
    await env.check_pages("after the pairs", 0)
    await env.sweep("after the pairs")
    if min(kinds.values()) < HEAD_REUSE_EACH:
        env.fail(f"frame B took frame A's head page {counts['reused']} times in {number} pairs, {HEAD_REUSE_EACH} "
                 f"wanted for each of lone and shared A and staggered and joint B, {kinds}")
    if counts["writer_end"] < number // 2:
        env.fail(f"only {counts['writer_end']} of {number} A frames had every copy ended before their last beat")
    env.finish()


@pytest.mark.parametrize("which", ["small"])
def test_top_flush_around_writer_end(which):
    run_top(which, __file__, "flush_around_writer_end")


@pytest.mark.parametrize("which", ["small"])
def test_top_refused_lone_walker(which):
    run_top(which, __file__, "refused_lone_walker")


@pytest.mark.parametrize("which", ["small"])
def test_top_refused_copy_granted_last(which):
    run_top(which, __file__, "refused_copy_granted_last")


@pytest.mark.parametrize("which", ["small"])
def test_top_head_page_reuse(which):
    run_top(which, __file__, "head_page_reuse")
