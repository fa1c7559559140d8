# Queue flush against readers, writers, grants and later copies

import sys
from pathlib import Path

import cocotb
import pytest

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

from model import queue_of  # noqa: E402
from model.admission import DECISION_LAG  # noqa: E402
from model.geometry import CELL_BYTES  # noqa: E402
from model.mmu import FLUSH_EFFECT_CYCLES, cut_return_cycles  # noqa: E402
from tb.admission import check_accounts, hold_ports, read_counter, register  # noqa: E402
from tb.bench import run_top  # noqa: E402
from tb.flush import (  # noqa: E402
    IRQ_FLUSH_DONE,
    Background,
    check_flushed,
    check_irq,
    fill_queue,
    flush,
    flush_status,
    queue_nonempty,
    quiet_totals,
    wait_flush,
    write_flush,
)
from tb.review_env import ReviewEnv  # noqa: E402

SLOW_READY = 0.12
RETURN_CYCLES = 2


def deliveries_on(env, port, streams, start=0):
    return [delivery for delivery in env.model.deliveries[start:]
            if delivery.copy.port == port and delivery.copy.frame.user.stream in streams]


@cocotb.test()
async def flush_beside_reader(dut):
    env = ReviewEnv(dut, watchdog=400_000)
    await env.start()
    ports = env.geometry.num_ports
    rng = env.rng
    env.scheduler.enabled = True
    flushed_counts = {}

    for round_number in range(3):
        src = round_number % ports
        reader = (src + 1) % ports
        flushed = (src + 2) % ports
        class_id = 2 + round_number
        queue = queue_of(flushed, class_id)
        others = [port for port in range(ports) if port not in (src, reader, flushed)]
        env.log.info("round %d: multicast from port %d to reader port %d and flushed queue %d (port %d class %d)",
                     round_number, src, reader, queue, flushed, class_id)

        # Multicast frames queued on both ports with both held
        hold_ports(env, [reader, flushed])
        specs = [env.forwarding.frame(src, 1 << reader | 1 << flushed, rng.randint(8 * CELL_BYTES, 30 * CELL_BYTES),
                                      class_id=class_id) for _ in range(8)]
        streams = {spec.stream for spec in specs}
        mark = len(env.model.deliveries)
        for spec in specs:
            env.send(spec)
        await env.wait_for(env.sources_idle, 40_000, "multicast frames sent")
        await env.cycles(200)

        # Other traffic takes freed pages at once, so a page freed early would be overwritten
        background = Background(env, others, others)
        background.start()

        # The reader sends slowly, and the flush comes while it is inside a frame
        walks = len(env.pages.walks)
        env.set_backpressure(SLOW_READY, [reader])
        hold_ports(env, [flushed])
        await env.wait_for(lambda: any(walk.port == reader and walk.stream in streams
                                       for walk in env.pages.walks[walks:]), 20_000, "first reader grant", step=4)
        # Later rounds flush after the reader has finished some frames, whose flushed copy then releases them
        await env.wait_for(lambda: len(deliveries_on(env, reader, streams, mark)) >= round_number, 40_000,
                           f"{round_number} reader copies sent", step=8)
        await env.cycles(100)
        sent_before = len(deliveries_on(env, reader, streams, mark))
        env.log.info("flush while the reader is inside frame %d of %d", sent_before + 1, len(specs))
        _, status = await flush(env, queue)
        if status["removed"] != len(specs):
            env.fail(f"flush removed {status['removed']} copies, expected the {len(specs)} held ones")
        flushed_counts[queue] = flushed_counts.get(queue, 0) + len(specs)
        if queue_nonempty(env, queue):
            env.fail(f"o_q_nonempty of queue {queue} high after the flush")

        # The reader finishes every frame whole
        await env.wait_for(lambda: len(deliveries_on(env, reader, streams, mark)) == len(specs), 100_000,
                           "reader copies sent")
        background.stop()
        env.set_backpressure(1.0, [reader])
        await quiet_totals(env)
        if deliveries_on(env, flushed, streams, mark):
            env.fail("a flushed copy left its port")
        env.report_pages(f"round {round_number}")

    await check_flushed(env, flushed_counts)
    env.log.info("flush beside a reader: %s", env.model.stats)


@cocotb.test()
async def flush_cut_through_writer(dut):
    env = ReviewEnv(dut, watchdog=500_000)
    await env.start()
    ports = env.geometry.num_ports
    env.scheduler.enabled = True
    src = 0
    cells = 120
    flushed_counts = {}

    # Multicast with the other copy reading behind the writer, multicast with both held, and a lone copy
    cases = [("other copy reading", 1, 2, False), ("other copy held", 3, 4, True), ("only copy", 5, None, False)]
    for label, flushed, other, hold_other in cases:
        flushed = flushed % ports
        class_id = 3
        queue = queue_of(flushed, class_id)
        port_map = 1 << flushed | (1 << other if other is not None else 0)
        env.log.info("%s: cut-through frame of %d cells from port %d, copy on queue %d flushed mid-write", label,
                     cells, src, queue)
        hold_ports(env, [flushed] + ([other] if hold_other else []))
        env.set_ingress_gaps(0.3, [src])
        spec = env.forwarding.frame(src, port_map, cells * CELL_BYTES - 9, class_id=class_id, cut_through=True)
        mark = len(env.model.deliveries)
        env.send(spec)

        # Flush once the first cells are in
        await env.wait_for(lambda: env.model.rx[src] is not None and env.model.rx[src].cells_seen >= 12, 20_000,
                           "first cells written", step=8)
        frame = env.model.rx[src]
        if not frame.cut_through:
            env.fail(f"frame of stream 0x{spec.stream:03x} not taken as cut-through")
        await flush(env, queue)
        done = env.cycle()
        flushed_counts[queue] = flushed_counts.get(queue, 0) + 1
        if env.model.rx[src] is not frame:
            env.fail("the writer finished before the flush was done, so the case was not reached")
        written = frame.cells_seen

        # The cut returns every charge of the removed copy within the flush's cut time of the removal
        await env.cycles(done + cut_return_cycles(env.geometry, "flush") - env.cycle())
        after_flush = await register(env, "DEPTH", queue)
        band = env.model.depth(queue)
        env.log.info("flush done with %d of %d cells written, DEPTH of the flushed queue %d from %d cycles after the "
                     "status showed it done, model %d to %d", written, cells, after_flush,
                     cut_return_cycles(env.geometry, "flush"), band.low, band.high)
        if after_flush or not band.low <= after_flush <= band.high:
            env.fail(f"{label}: DEPTH of the flushed queue {queue} reads {after_flush} with the writer active, "
                     f"model {band.low} to {band.high}, where the cut returns every charge of the removed copy")

        # Let the writer store more cells, then stop it and compare the accounts
        await env.wait_for(lambda: frame.cells_seen >= written + 16, 20_000, "16 more cells written", step=8)
        source = env.sources[src]
        source.clear_pause_generator()
        source.pause = True
        await env.cycles(64)
        depth = await register(env, "DEPTH", queue)
        env.log.info("writer paused at %d cells, DEPTH of the flushed queue %d", frame.cells_seen, depth)
        if depth > after_flush:
            env.fail(f"DEPTH of the flushed queue {queue} grew from {after_flush} to {depth} after the flush, so "
                     f"admission still charges the removed copy")

        # The removed copy keeps no charge after the cut, also when it was the only copy
        band = env.model.depth(queue)
        env.log.info("%s: DEPTH of the flushed queue %d with the writer active, model %d to %d", label, depth,
                     band.low, band.high)
        if depth or not band.low <= depth <= band.high:
            env.fail(f"{label}: DEPTH of the flushed queue {queue} reads {depth} with the writer active, model "
                     f"{band.low} to {band.high}, where the cut returned every charge of the removed copy")
        watched = [queue] + ([queue_of(other, class_id)] if other is not None else [])
        await check_accounts(env, queues=watched)
        env.set_ingress_gaps(0.3, [src])
        await env.wait_for(lambda: env.model.rx[src] is None, 40_000, "writer finished", step=16)

        # Read once the last cell has reached the writer, which ends the frame there, and its returns show
        await env.cycles(DECISION_LAG + RETURN_CYCLES)
        depth = await register(env, "DEPTH", queue)
        if depth:
            env.fail(f"DEPTH of the flushed queue {queue} reads {depth} after its writer ended")

        env.set_ingress_gaps(1.0, [src])
        await quiet_totals(env)
        if other is not None:
            whole = [d for d in deliveries_on(env, other, {spec.stream}, mark) if not d.copy.abort]
            if len(whole) != 1:
                env.fail(f"the copy on port {other} did not arrive whole")
        if deliveries_on(env, flushed, {spec.stream}, mark):
            env.fail("the flushed copy left its port")
        env.report_pages(label)

    await check_flushed(env, flushed_counts)
    env.log.info("flush against a cut-through writer: %s", env.model.stats)


@cocotb.test()
async def flush_against_grants(dut):
    env = ReviewEnv(dut, watchdog=400_000)
    await env.start()
    ports = env.geometry.num_ports
    env.scheduler.enabled = True
    port = 0
    src = 1 % ports
    class_id = 4
    queue = queue_of(port, class_id)
    count = 40
    grants = []
    env.scheduler.listeners.append(lambda grant: grants.append(grant) if grant.port == port else None)
    removed_total = 0

    # The flush meets a stream of grants on its queue at a different point in each round
    for round_number in range(5):
        hold_ports(env, [port])
        await fill_queue(env, queue, [src], count)
        before = len(grants)
        lead = 2 + 3 * round_number
        env.log.info("round %d: %d one-cell copies on queue %d, flush after %d grants", round_number, count, queue,
                     lead)
        hold_ports(env, [])
        await env.wait_for(lambda: len(grants) - before >= lead, 10_000, f"{lead} grants", step=1)
        start, written = await write_flush(env, queue)
        status = await wait_flush(env, queue)
        after = [grant.cycle for grant in grants[before:] if grant.cycle >= start]
        late = [cycle for cycle in after if cycle > written + FLUSH_EFFECT_CYCLES]
        env.log.info("round %d: %d grants before the write, %d during it, last at cycle %s, %d removed", round_number,
                     len(grants) - before - len(after), len(after), after[-1] if after else None, status["removed"])
        if late:
            env.fail(f"grants at cycles {late} on queue {queue} after the flush must have taken effect "
                     f"(written at cycle {written})")
        if status["removed"] + len(grants) - before != count:
            env.fail(f"{status['removed']} removed and {len(grants) - before} granted of {count} copies")
        removed_total += status["removed"]
        await env.cycles(64)
        if queue_nonempty(env, queue):
            env.fail(f"o_q_nonempty of queue {queue} high after the flush")
        await quiet_totals(env)

    await check_flushed(env, {queue: removed_total})
    env.log.info("flush against grants: %d copies removed in all, %s", removed_total, env.model.stats)


@cocotb.test()
async def flush_keeps_later_copies(dut):
    env = ReviewEnv(dut, watchdog=400_000)
    await env.start()
    ports = env.geometry.num_ports
    env.scheduler.enabled = True
    port = 3 % ports
    class_id = 1
    queue = queue_of(port, class_id)
    early_sources = [0, 1, 2]
    late_sources = [4 % ports, 5 % ports]
    count = 150
    late_count = 30

    hold_ports(env, [port])
    await fill_queue(env, queue, early_sources, count)

    # New copies arrive while the flush removes the old ones, one a cycle
    start, written = await write_flush(env, queue)
    await env.cycles(10)
    late = []
    for number in range(late_count):
        spec = env.forwarding.unicast(late_sources[number % len(late_sources)], port, CELL_BYTES, class_id=class_id)
        late.append(spec)
        env.send(spec)
    first_end = env.cycle() + 8
    status = await wait_flush(env, queue)
    env.log.info("flush written at cycle %d, later copies from cycle %d on, %d copies removed", written, first_end,
                 status["removed"])
    if status["removed"] < count:
        env.fail(f"flush removed {status['removed']} copies, fewer than the {count} queued before it")
    await env.wait_for(env.sources_idle, 20_000, "later frames sent")
    await env.cycles(200)
    depth = await register(env, "DEPTH", queue)
    band = env.model.depth(queue)
    env.log.info("DEPTH of queue %d with the later copies held: %d, model %d to %d", queue, depth, band.low, band.high)
    if not band.low <= depth <= band.high:
        env.fail(f"DEPTH {depth} of queue {queue}, model {band.low} to {band.high}")

    mark = len(env.model.deliveries)
    await quiet_totals(env)
    kept = [d for d in env.model.deliveries[mark:] if d.copy.port == port]
    env.log.info("%d of the %d later copies sent after the flush", len(kept), late_count)
    if len(kept) + status["removed"] - count != late_count:
        env.fail(f"{len(kept)} later copies sent and {status['removed'] - count} removed of {late_count}")
    await check_flushed(env, {queue: status["removed"]})


@cocotb.test()
async def flush_status_and_refusals(dut):
    env = ReviewEnv(dut, watchdog=400_000)
    await env.start()
    geometry = env.geometry
    ports = geometry.num_ports
    env.scheduler.enabled = True
    await register(env, "IRQ_ENABLE", value=IRQ_FLUSH_DONE)

    # A queue number beyond the build is refused
    status = await flush_status(env)
    if status["refused"] or status["busy"]:
        env.fail(f"FLUSH_STATUS {status} out of reset")
    for number in (geometry.num_queues, 127):
        await write_flush(env, number, track=False)
        await env.cycles(FLUSH_EFFECT_CYCLES + 8)
        status = await flush_status(env)
        env.log.info("START for queue %d, not in the build: %s", number, status)
        if not status["refused"] or status["busy"] or status["queue"] or status["removed"]:
            env.fail(f"FLUSH_STATUS {status} after START for queue {number}, which is not in the build")
    await check_irq(env, False, "after refused STARTs (no flush ran)")

    # A START while a flush runs is refused and leaves its queue alone
    await env.core_reset()
    await register(env, "IRQ_ENABLE", value=IRQ_FLUSH_DONE)
    status = await flush_status(env)
    if status["refused"]:
        env.fail(f"FLUSH_STATUS {status} after a core reset")
    long_queue = queue_of(4 % ports, 0)
    short_queue = queue_of(5 % ports, 0)
    hold_ports(env, [4 % ports, 5 % ports])
    await fill_queue(env, long_queue, [0, 1, 2, 3], 200)
    await fill_queue(env, short_queue, [0, 1], 20)
    await write_flush(env, long_queue)
    await env.cycles(FLUSH_EFFECT_CYCLES + 8)
    await write_flush(env, short_queue, track=False)
    status = await flush_status(env)
    env.log.info("second START while the first flush runs: %s", status)
    if not status["refused"]:
        env.fail(f"FLUSH_STATUS {status} after START while a flush runs")
    status = await wait_flush(env, long_queue)
    if status["removed"] != 200:
        env.fail(f"flush removed {status['removed']} copies of 200")
    depth = await register(env, "DEPTH", short_queue)
    if depth != 20:
        env.fail(f"DEPTH of queue {short_queue} reads {depth} after a refused START, expected 20")

    # FLUSH_DONE and the interrupt line
    await check_irq(env, True, "after the flush")
    await env.cycles(4)
    if not int(env.dut.o_irq.value):
        env.fail("o_irq low with FLUSH_DONE set and enabled")
    await register(env, "IRQ_STATUS", value=IRQ_FLUSH_DONE)
    await env.cycles(5)
    if int(env.dut.o_irq.value):
        env.fail("o_irq high after FLUSH_DONE was cleared")

    # An empty queue flushes at once, and the accepted START clears REFUSED
    empty_queue = queue_of(3 % ports, 2)
    _, status = await flush(env, empty_queue)
    if status["removed"] or status["refused"]:
        env.fail(f"FLUSH_STATUS {status} after the flush of an empty queue")
    await check_irq(env, True, "after the flush of an empty queue")
    await register(env, "IRQ_STATUS", value=IRQ_FLUSH_DONE)
    _, status = await flush(env, short_queue)
    if status["removed"] != 20:
        env.fail(f"flush removed {status['removed']} copies of 20")
    await check_flushed(env, {long_queue: 200, short_queue: 20, empty_queue: 0})

    # FLUSHED clears on a write
    await register(env, "FLUSHED", short_queue, value=0)
    value = await read_counter(env, "FLUSHED", short_queue)
    if value:
        env.fail(f"FLUSHED of queue {short_queue} reads {value} after a write")

    await quiet_totals(env)
    env.log.info("flush status and refusals: %s", env.model.stats)


@pytest.mark.parametrize("which", ["small"])
def test_top_flush_beside_reader(which):
    run_top(which, __file__, "flush_beside_reader")


@pytest.mark.parametrize("which", ["small"])
def test_top_flush_cut_through_writer(which):
    run_top(which, __file__, "flush_cut_through_writer")


@pytest.mark.parametrize("which", ["small", "large"])
def test_top_flush_against_grants(which):
    run_top(which, __file__, "flush_against_grants")


@pytest.mark.parametrize("which", ["small"])
def test_top_flush_keeps_later_copies(which):
    run_top(which, __file__, "flush_keeps_later_copies")


@pytest.mark.parametrize("which", ["small"])
def test_top_flush_status_and_refusals(which):
    run_top(which, __file__, "flush_status_and_refusals")
