# Cut copies returning their charges at the cut

import sys
from pathlib import Path

import cocotb
import pytest
from cocotb.triggers import RisingEdge

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

from model import ClassProfile, ModelError, queue_of  # noqa: E402
from model.admission import DECISION_LAG, Band  # noqa: E402
from model.geometry import BEATS_PER_CELL, CELL_BYTES, MAX_FRAME_LEN, cells_of  # noqa: E402
from model.mmu import WRITER_END_CYCLES, cut_return_cycles  # noqa: E402
from model.pages import Injection  # noqa: E402
from tb.admission import apply_settings, check_accounts, check_idle_accounts, hold_ports, register, \
    settings_with  # noqa: E402
from tb.bench import run_top  # noqa: E402
from tb.errors import ErrorsEnv  # noqa: E402
from tb.flush import IRQ_FLUSH_DONE, flush_status, write_flush  # noqa: E402

SCHEDULED = 7
BEST_EFFORT = 2
RESERVED = 128
STORED_CELLS = 100
BROKEN_AT = 5

# Cells of the frame sent after the cut, kept below the reservation by the cells that the model lets the paused
# writer's frame add to its band
FITTING_CELLS = RESERVED - 8
SETTLE = 4 * DECISION_LAG
IRQ_LIMIT = 2_000
DELIVERY_LIMIT = 10_000
FREE_WAIT = 400

# Longest time a released frame's pages are outside both the charges and U, by build
RELEASE_GAP = {"large": 28, "small": 19}


async def pause_at(env, spec, cells, limit=200_000):
    """Stop a frame's source once the given number of its cells has been taken, and wait until they are decided."""
    source = env.sources[spec.src]
    waited = 0
    while True:
        await env.edge
        frame = env.model.rx[spec.src]
        if frame is not None and frame.user.stream == spec.stream and frame.beats >= cells * BEATS_PER_CELL:
            source.pause = True
            break
        waited += 1
        if waited > limit:
            env.fail(f"frame of stream 0x{spec.stream:03x} did not reach cell {cells}")
    await env.cycles(SETTLE)
    frame = env.model.rx[spec.src]
    env.log.info("frame of stream 0x%03x paused at %d beats (%d cells)", spec.stream, frame.beats, cells)
    return frame


async def uncharged_after_writer_end(env, label, frame_end):
    """Read UNCHARGED_PAGES and SHARED_USE once the writer end and the release gap after it have passed. The pages
    of a frame left with no paying copy count in U from its cut on, and as a released frame's after the writer
    end, so they must be in both. Reclaim frees pages during the reads, so the model takes the allocated pages
    before and after them."""
    await env.cycles(frame_end + WRITER_END_CYCLES + RELEASE_GAP[env.geometry.name] - env.cycle())
    model = env.model
    accounts = model.accounts
    before = env.allocated_pages()
    uncharged = await register(env, "UNCHARGED_PAGES") & 0xFFFF
    shared = await register(env, "SHARED_USE") & 0xFFFF
    after = env.allocated_pages()
    cycle = env.cycle()
    reserved = sum(min(high, limit) for high, limit in zip(accounts.queue_high, model.settings.reservation))
    low = max(0, after - accounts.pages_high - accounts.unpaid(cycle))
    high = before - accounts.pages_low
    env.log.info("%s: UNCHARGED_PAGES %d and SHARED_USE %d from %d cycles after the last beat, %d to %d pages "
                 "allocated", label, uncharged, shared, env.cycle() - frame_end, before, after)
    if not low <= uncharged <= high:
        env.defer(f"{label}: UNCHARGED_PAGES {uncharged} after the writer end, model {low} to {high}")
    if shared < after - reserved - accounts.unpaid(cycle):
        env.defer(f"{label}: SHARED_USE {shared} after the writer end, below the {after} allocated pages less the "
                  f"reserved parts {reserved}")


def check_value(env, label, name, value, band):
    """A reading must equal the model's value, and the model must give one value there."""
    if band.low != band.high:
        env.defer(f"{label}: the model gives {name} {band.low} to {band.high}, not one value")
    if not band.low <= value <= band.high:
        env.defer(f"{label}: {name} reads {value}, model {band.low} to {band.high}")
    env.log.info("%s: %s %d, model %s", label, name, value,
                 band.low if band.low == band.high else f"{band.low} to {band.high}")


async def depth_at(env, queue, cycle):
    """Read DEPTH with the access starting at a cycle, and return the value and the start."""
    await env.cycles(cycle - env.cycle())
    start = env.cycle()
    return await register(env, "DEPTH", queue), start


async def flush_cut(env, queue, label):
    """Flush a queue holding one cut-through copy of an active writer, and read its DEPTH as soon as the cut's
    charges must be back.

    The flush is done when o_irq rises on FLUSH_DONE, so the removal, which is the cut request, is no later than
    that edge, and DEPTH is read from the flush's cut-return time after it."""
    await register(env, "IRQ_STATUS", value=IRQ_FLUSH_DONE)
    await register(env, "IRQ_ENABLE", value=IRQ_FLUSH_DONE)
    _, written = await write_flush(env, queue)
    irq = env.dut.o_irq
    while not (irq.value.is_resolvable and int(irq.value)):
        await RisingEdge(env.dut.i_clk)
        if env.cycle() - written > IRQ_LIMIT:
            env.fail(f"{label}: no FLUSH_DONE within {IRQ_LIMIT} cycles of the flush of queue {queue}")
    done = env.cycle()
    depth, start = await depth_at(env, queue, done + cut_return_cycles(env.geometry, "flush"))

    # Tell the model, then compare the early reading with the accounts it could show
    status = await flush_status(env)
    if status["busy"] or status["queue"] != queue:
        env.fail(f"{label}: FLUSH_STATUS {status} after FLUSH_DONE")
    removed = env.model.flush_done(queue, status["removed"], done)
    env.log.info("%s: flush of queue %d written at cycle %d, FLUSH_DONE on o_irq at %d, %d copy removed", label,
                 queue, written, done, len(removed))
    await register(env, "IRQ_ENABLE", value=0)
    await register(env, "IRQ_STATUS", value=IRQ_FLUSH_DONE)
    env.model.advance(start)
    check_value(env, f"{label}, {start - done} cycles after FLUSH_DONE", f"DEPTH of queue {queue}", depth,
                env.model.depth(queue))
    return done


async def compare_accounts(env, label, queue):
    """Compare the accounts with the model, and on a difference go on with the case and fail at its end."""
    try:
        await check_accounts(env, queues=[queue])
    except ModelError as error:
        env.defer(f"{label}: {error}")


async def reserved_set_up(env, queue):
    """A reservation on one scheduled queue, with overflow off so that a cell above it is refused for sure."""
    geometry = env.geometry
    profiles = {SCHEDULED: ClassProfile(scheduled=True, overflow=False)}
    shared_size = geometry.num_pages - 512 - RESERVED
    await apply_settings(env, settings_with(env, reservations={queue: RESERVED}, shared_size=shared_size,
                                            profiles=profiles))
    env.scheduler.enabled = True


def big_frame(env, src, port_map, class_id):
    spec = env.forwarding.frame(src, port_map, MAX_FRAME_LEN, class_id=class_id, cut_through=True)
    env.log.info("cut-through frame of %d bytes (%d cells) from port %d to ports 0x%x, class %d", MAX_FRAME_LEN,
                 cells_of(MAX_FRAME_LEN), src, port_map, class_id)
    return spec


async def send_fitting(env, src, port, queue, label):
    """Send a scheduled frame that fits the reservation once the cut's charges are back, deliver it and check that
    it was admitted whole."""
    spec = env.forwarding.unicast(src, port, FITTING_CELLS * CELL_BYTES - 11, class_id=SCHEDULED)
    mark = len(env.model.deliveries)
    refused = len(env.model.refused)
    env.send(spec)
    await env.wait_for(lambda: env.sources[src].idle(), 40_000, "fitting frame sent")
    await env.cycles(SETTLE)
    depth = await register(env, "DEPTH", queue)
    check_value(env, f"{label}, fitting frame of {FITTING_CELLS} cells queued", f"DEPTH of queue {queue}", depth,
                env.model.depth(queue))
    for copy in env.model.refused[refused:]:
        env.defer(f"{label}: the model refused {copy.describe()} at cell {copy.refused_cell}")

    # Deliver it, byte for byte through the model
    hold_ports(env, [])
    waited = 0
    while not [d for d in env.model.deliveries[mark:] if d.copy.frame.user.stream == spec.stream]:
        if waited > DELIVERY_LIMIT:
            env.defer(f"{label}: the scheduled frame of {FITTING_CELLS} cells within the reservation of queue "
                      f"{queue} was not delivered, DEPTH read {depth} with it queued")
            return False
        await env.cycles(64)
        waited += 64
    delivery = next(d for d in env.model.deliveries[mark:] if d.copy.frame.user.stream == spec.stream)
    if delivery.abort or delivery.length != len(spec.data):
        env.defer(f"{label}: fitting frame left with {delivery.length} bytes, abort {int(delivery.abort)}")
    env.log.info("%s: fitting frame of %d bytes admitted and delivered whole on port %d at cycle %d", label,
                 len(spec.data), port, delivery.last_cycle)
    return True


async def back_to_zero(env, label):
    hold_ports(env, [])
    env.set_ingress_gaps(1.0)
    await env.drain(limit=400_000)
    await check_idle_accounts(env)
    free = await register(env, "FREE_PAGES")
    if free != env.geometry.num_pages:
        env.defer(f"{label}: FREE_PAGES {free} once idle")
    env.log.info("%s: every account zero, %d pages free", label, free)


@cocotb.test()
async def cut_copy_flush_reservation(dut):
    env = ErrorsEnv(dut, watchdog=2_000_000)
    await env.start()
    await env.setting("SCRUB_INTERVAL", 0)
    src, port = 0, 3
    queue = queue_of(port, SCHEDULED)
    await reserved_set_up(env, queue)
    hold_ports(env, [port])

    # The frame stops inside the reservation with its writer active
    spec = big_frame(env, src, 1 << port, SCHEDULED)
    mark = len(env.pages.alloc_log)
    env.send(spec)
    frame = await pause_at(env, spec, STORED_CELLS)
    if not frame.cut_through:
        env.fail(f"frame of stream 0x{spec.stream:03x} not taken as cut-through")
    depth = await register(env, "DEPTH", queue)
    check_value(env, "before the flush", f"DEPTH of queue {queue}", depth, env.model.depth(queue))

    # Cut the only copy and read the accounts with the writer still active
    label = "flushed copy"
    await flush_cut(env, queue, label)
    if env.model.rx[src] is not frame:
        env.fail(f"{label}: the frame ended before the cut")
    await compare_accounts(env, f"{label}, writer active", queue)
    allocated = len(env.pages.alloc_log) - mark
    uncharged = await register(env, "UNCHARGED_PAGES")
    env.log.info("%s: %d pages stored for the frame, UNCHARGED_PAGES %d with the writer active", label, allocated,
                 uncharged)

    # The reservation is free again for a scheduled frame
    if not await send_fitting(env, src + 1, port, queue, label):
        env.finish()
    hold_ports(env, [port])
    depth = await register(env, "DEPTH", queue)
    check_value(env, f"{label}, fitting frame sent", f"DEPTH of queue {queue}", depth, env.model.depth(queue))

    # The rest of the frame is taken without a page, and the writer ends with its last beat
    before = len(env.pages.alloc_log)
    env.resume(spec)
    await env.wait_for(lambda: env.model.rx[src] is None, 200_000, "rest of the frame taken", step=1)
    await uncharged_after_writer_end(env, label, env.cycle())
    await env.cycles(SETTLE)
    late = len(env.pages.alloc_log) - before
    if late:
        env.defer(f"{label}: {late} pages allocated for the rest of a frame with no copy")
    await compare_accounts(env, f"{label}, writer ended", queue)
    await back_to_zero(env, label)
    env.finish()


@cocotb.test()
async def cut_copy_link_error_reservation(dut):
    env = ErrorsEnv(dut, watchdog=2_000_000)
    await env.start()
    await env.setting("SCRUB_INTERVAL", 0)
    src, port = 0, 3
    queue = queue_of(port, SCHEDULED)
    await reserved_set_up(env, queue)
    hold_ports(env, [port])
    label = "broken walk"

    # Break the link of cell BROKEN_AT with a double-bit error, and stop the frame inside the reservation
    spec = big_frame(env, src, 1 << port, SCHEDULED)
    mark = len(env.pages.alloc_log)
    await env.send_held_at(spec, BROKEN_AT + 1)
    injection = Injection("chain", True)
    await env.arm(injection)
    env.model.break_chain(spec.stream, BROKEN_AT + 1, 1)
    env.resume(spec)
    frame = await pause_at(env, spec, STORED_CELLS)
    await env.wait_fired(injection)
    if not frame.cut_through:
        env.fail(f"frame of stream 0x{spec.stream:03x} not taken as cut-through")
    depth = await register(env, "DEPTH", queue)
    check_value(env, "before the walk", f"DEPTH of queue {queue}", depth, env.model.depth(queue))

    # The walker stops at the broken link while the writer is active, which cuts the copy
    ends = []
    env.tx_listeners.append(lambda delivery: delivery.copy.frame is frame and ends.append(delivery))
    env.model.walk_stopped_after(frame, len(env.pages.alloc_log) - mark)
    hold_ports(env, [])
    await env.wait_for(lambda: ends, 40_000, "broken copy ended", step=1)
    hold_ports(env, [port])
    end = ends[0]
    if not end.copy.delivered or env.model.rx[src] is not frame:
        env.fail(f"{label}: the walk did not end while the writer was active")

    # A lone walker raises its finish once its last free has passed the free port, so the cut is timed from the
    # later of its last beat and its free of the last page before the broken one
    stored = [page for _, page in env.pages.alloc_log[mark:mark + BROKEN_AT]]
    behind = set(stored[1:])
    freed = {}
    waited = 0
    while not behind <= set(freed) and waited < FREE_WAIT:
        await env.edge
        waited += 1
        freed = {page: cycle for cycle, source, page in env.pages.free_log if source == port and page in behind}
    if not behind <= set(freed):
        env.defer(f"{label}: the lone walker freed {len(freed)} of the {len(behind)} pages behind it")
    request = max([end.last_cycle] + list(freed.values()))
    env.model.walker_finished(frame, request)
    depth, start = await depth_at(env, queue, request + cut_return_cycles(env.geometry, "walker"))
    env.model.advance(start)
    check_value(env, f"{label}, {start - request} cycles after the later of the last beat at {end.last_cycle} and "
                f"the last free", f"DEPTH of queue {queue}", depth, env.model.depth(queue))
    await compare_accounts(env, f"{label}, writer active", queue)

    # The reservation is free again for a scheduled frame
    pages = [page for _, page in env.pages.alloc_log[mark:]]
    if not await send_fitting(env, src + 1, port, queue, label):
        env.finish()
    hold_ports(env, [port])

    # The rest of the frame is dropped, and the pages past the link wait for the sweep
    before = len(env.pages.alloc_log)
    env.resume(spec)
    await env.wait_for(lambda: env.model.rx[src] is None, 200_000, "rest of the frame taken", step=16)
    await env.cycles(2_000)
    env.catch_up()
    late = len(env.pages.alloc_log) - before
    env.log.info("%s: %d pages allocated for the frame, writer stopped at cell %s, %d after the rest of it came",
                 label, len(pages), frame.stop_cell, late)
    if late:
        env.defer(f"{label}: {late} pages allocated for the rest of a frame with no copy")
        pages += [page for _, page in env.pages.alloc_log[before:]]
    await compare_accounts(env, f"{label}, writer ended", queue)
    broken = env.ledger.break_frame(pages, BROKEN_AT, 1)
    leaked = env.ledger.settle(broken, env.cycle())
    await env.check_pages(f"{label}, before the sweep", len(leaked))
    await env.sweep(f"{label}, recovery")
    await env.check_pages(f"{label}, after the sweep", 0)
    await back_to_zero(env, label)
    env.finish()


async def exact_accounts(env, label, queues, src):
    """Read DEPTH of the queues, INGRESS_SHARED of the source, SHARED_USE, UNCHARGED_PAGES and FREE_PAGES with the
    traffic paused, and require each to equal the model's one value.

    Every stored page of the frame is charged while a copy pays for it, so the pages the model charges are the
    allocated pages, and the uncharged pages follow from them."""
    model = env.model
    accounts = model.accounts
    await env.cycles(SETTLE)
    for queue in queues:
        check_value(env, label, f"DEPTH of queue {queue}", await register(env, "DEPTH", queue), model.depth(queue))
    check_value(env, label, f"INGRESS_SHARED of port {src}", await register(env, "INGRESS_SHARED", src),
                model.ingress_shared(src))
    total = env.geometry.num_pages
    charged = Band(accounts.pages_low, accounts.pages_high)
    free = await register(env, "FREE_PAGES")
    check_value(env, label, "FREE_PAGES", free, Band(total - charged.high, total - charged.low))
    if env.free_count() != free:
        env.defer(f"{label}: free_count {env.free_count()} against FREE_PAGES {free}")
    uncharged = await register(env, "UNCHARGED_PAGES") & 0xFFFF
    check_value(env, label, "UNCHARGED_PAGES", uncharged, Band(total - free - charged.high, total - free - charged.low))
    shared = await register(env, "SHARED_USE") & 0xFFFF
    check_value(env, label, "SHARED_USE", shared, accounts.shared_use(model.settings.reservation, env.cycle()))


@cocotb.test()
async def cut_copy_multicast_exact(dut):
    env = ErrorsEnv(dut, watchdog=2_000_000)
    await env.start()
    await env.setting("SCRUB_INTERVAL", 0)
    env.scheduler.enabled = True
    src, cut_port, kept_port = 0, 4, 7
    cut_queue = queue_of(cut_port, BEST_EFFORT)
    kept_queue = queue_of(kept_port, BEST_EFFORT)
    queues = [cut_queue, kept_queue]
    hold_ports(env, [cut_port, kept_port])
    cells = cells_of(MAX_FRAME_LEN)
    first, second = STORED_CELLS, STORED_CELLS + 60

    # Both copies charged for the first cells
    spec = big_frame(env, src, 1 << cut_port | 1 << kept_port, BEST_EFFORT)
    env.send(spec)
    frame = await pause_at(env, spec, first)
    if not frame.cut_through:
        env.fail(f"frame of stream 0x{spec.stream:03x} not taken as cut-through")
    await exact_accounts(env, f"both copies at cell {first}", queues, src)

    # Cut one copy, then let the writer go on for the other
    label = "cut copy"
    await flush_cut(env, cut_queue, label)
    await exact_accounts(env, f"{label}, writer paused at cell {first}", queues, src)
    env.resume(spec)
    await pause_at(env, spec, second)
    await exact_accounts(env, f"{label}, writer paused at cell {second}", queues, src)
    env.resume(spec)
    await env.wait_for(lambda: env.model.rx[src] is None, 200_000, "rest of the frame taken", step=16)
    await exact_accounts(env, f"{label}, all {cells} cells written", queues, src)

    # The kept copy leaves whole, then every account is back at zero
    mark = len(env.model.deliveries)
    hold_ports(env, [])
    await env.wait_for(lambda: any(d.copy.frame is frame for d in env.model.deliveries[mark:]), 100_000,
                       "kept copy delivered")
    delivery = next(d for d in env.model.deliveries[mark:] if d.copy.frame is frame)
    if delivery.copy.port != kept_port or delivery.abort or delivery.length != MAX_FRAME_LEN:
        env.defer(f"kept copy left on port {delivery.copy.port} with {delivery.length} bytes, abort "
                  f"{int(delivery.abort)}")
    env.log.info("kept copy of %d bytes delivered whole on port %d", delivery.length, delivery.copy.port)
    await env.drain(limit=200_000)
    await exact_accounts(env, "after the drain", queues, src)
    await back_to_zero(env, "multicast with a cut copy")
    env.finish()


@pytest.mark.parametrize("which", ["large"])
def test_top_cut_copy_flush_reservation(which):
    run_top(which, __file__, "cut_copy_flush_reservation")


@pytest.mark.parametrize("which", ["large"])
def test_top_cut_copy_link_error_reservation(which):
    run_top(which, __file__, "cut_copy_link_error_reservation")


@pytest.mark.parametrize("which", ["large"])
def test_top_cut_copy_multicast_exact(which):
    run_top(which, __file__, "cut_copy_multicast_exact")
