# Accounting with the shared pool full: flushes, discards, refused and broken copies

import sys
from pathlib import Path

import cocotb
import pytest

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

from model import ClassProfile, ModelError, Verdict, queue_of  # noqa: E402
from model.geometry import BEATS_PER_CELL, CELL_BYTES  # noqa: E402
from model.mmu import cut_return_cycles  # noqa: E402
from model.pages import Injection  # noqa: E402
from tb.admission import (  # noqa: E402
    apply_settings,
    check_accounts,
    check_idle_accounts,
    hold_ports,
    register,
    registers,
    settings_with,
)
from tb.bench import run_top  # noqa: E402
from tb.env import TopEnv  # noqa: E402
from tb.errors import ErrorsEnv  # noqa: E402
from tb.flush import flush, flush_allowed, flush_timed  # noqa: E402
from tb.scheduler import Gates  # noqa: E402
from tb.traffic import Background, keep_gap  # noqa: E402

SCHEDULED = 7
EAGER = {0: ClassProfile(green_shift=3), 1: ClassProfile(green_shift=3)}
SLOWEST_RECLAIM = 255
SWEEP_AUTO = 0x0214
FILL_CELLS = 4
SOURCE_SETTLE = 200

# Allow two cells past the model's writer stop, because a walker's end cuts only the cells decided 6 or more cycles
# after the walk ends, and the model sees the end later, at the copy's last beat
CELLS_ON_THE_WAY = 2


def scheduled_profile(overflow=True, green_shift=0):
    return ClassProfile(scheduled=True, overflow=overflow, green_shift=green_shift)


async def fill_shared_pool(env, sources, port, shared_size, share=1.25):
    """Best effort of classes 0 and 1, with alpha 8, onto a held port. The default sends more than the pool, so
    that their thresholds refuse the rest, and a share below 0.9 stays clear of the thresholds."""
    frames = int(shared_size * share) // FILL_CELLS
    env.log.info("fill the shared pool of %d pages: %d frames of %d cells from ports %s to held port %d",
                 shared_size, frames, FILL_CELLS, list(sources), port)
    for number in range(frames):
        env.send(env.forwarding.unicast(sources[number % len(sources)], port, FILL_CELLS * CELL_BYTES - 3,
                                        class_id=number % 2))
    await env.wait_for(env.sources_idle, 60 * frames + 20_000, "fill frames sent")
    await env.cycles(300)
    shared = await register(env, "SHARED_USE") & 0xFFFF
    env.log.info("shared pool filled: SHARED_USE %d of %d, free_count %d", shared, shared_size, env.free_count())
    return shared


def copies_on(env, queues, whole=True):
    return [delivery for delivery in env.model.deliveries
            if delivery.copy.queue in queues and not (whole and delivery.abort)]


def scheduled_losses(env, queues, expected):
    """Scheduled copies within their reservation that the model refused or that never left whole."""
    refused = [copy for copy in env.model.refused if copy.queue in queues]
    sent = len(copies_on(env, queues))
    env.log.info("scheduled copies on queues %s: %d sent whole of %d, %d refused", sorted(queues), sent, expected,
                 len(refused))
    return refused, expected - sent


async def back_to_zero(env, label, limit=200_000):
    """Release every port, drain, and read every account and the page total back at zero."""
    hold_ports(env, [])
    env.set_backpressure(1.0)
    env.set_ingress_gaps(1.0)
    await env.drain(limit=limit)
    await check_idle_accounts(env)
    free = await register(env, "FREE_PAGES")
    if free != env.geometry.num_pages:
        env.fail(f"{label}: FREE_PAGES {free} once idle")
    if not env.model.reservations_set():
        env.fail(f"{label}: no reservation set, so the third invariant was not checked")
    env.log.info("%s: every DEPTH, SHARED_USE, UNCHARGED_PAGES and INGRESS_SHARED zero, %d pages free; least "
                 "margin of the third invariant %d pages", label, free, env.reserve_margin)


async def compare_accounts(env, label, queues=None):
    """Compare the accounts with the model, and on a difference go on with the case and fail at its end."""
    try:
        await check_accounts(env, queues=queues)
    except ModelError as error:
        env.defer(f"{label}: {error}")


async def depth_within_model(env, queue):
    """Read DEPTH of a queue while cells arrive, against the model's band over the read, with the cells that the
    design may not have decided yet."""
    accounts = env.model.accounts
    low = accounts.queue_low[queue] - accounts.recent_queue[queue].sum(env.cycle())
    depth = await register(env, "DEPTH", queue)
    high = accounts.queue_high[queue]
    return depth, low, high


async def pause_at(env, spec, cells, limit=20_000):
    """Stop the source of a frame once the given number of its cells has been taken."""
    source = env.sources[spec.src]
    waited = 0
    while True:
        await env.edge
        frame = env.model.rx[spec.src]
        if frame is not None and frame.user.stream == spec.stream and frame.beats >= cells * BEATS_PER_CELL:
            source.pause = True
            return frame
        waited += 1
        if waited > limit:
            env.fail(f"frame of stream 0x{spec.stream:03x} did not reach cell {cells}")


async def cut_charges(env, label, queues, when):
    """Read DEPTH of flushed queues whose writer is still active. Each removed copy returned every charge at its
    cut, so the reading is within the model and zero."""
    depths = []
    for queue in queues:
        depth = await register(env, "DEPTH", queue)
        band = env.model.depth(queue)
        depths.append(depth)
        env.log.info("%s, %s: DEPTH of flushed queue %d reads %d, model %d to %d", label, when, queue, depth,
                     band.low, band.high)
        if depth or not band.low <= depth <= band.high:
            env.defer(f"{label}, {when}: DEPTH of flushed queue {queue} reads {depth}, model {band.low} to "
                      f"{band.high}, where the removed copy returned every charge at its cut")
    return depths


@cocotb.test()
async def flush_reserved_queue(dut):
    env = ErrorsEnv(dut, watchdog=3_000_000)
    await env.start()
    geometry = env.geometry
    rng = env.rng
    await env.setting("SCRUB_INTERVAL", 0)
    await env.setting("RECLAIM_SHARE", SLOWEST_RECLAIM)

    # One scheduled queue without overflow takes every page that the pool and the margin leave
    port = 5
    queue = queue_of(port, SCHEDULED)
    reserved = 1200
    shared_size = geometry.num_pages - 512 - reserved
    profiles = dict(EAGER)
    profiles[SCHEDULED] = scheduled_profile(overflow=False)
    await apply_settings(env, settings_with(env, reservations={queue: reserved}, shared_size=shared_size,
                                            profiles=profiles))
    env.scheduler.enabled = True
    fill_port = 4
    walkers = [0, 1, 2, 3]
    hold_ports(env, [port, fill_port])

    # Fill the reservation with frames of 30 cells, then the shared pool
    cells = 30
    first = [env.forwarding.unicast(rng.choice(walkers), port, cells * CELL_BYTES - 7, class_id=SCHEDULED)
             for _ in range((reserved - 60) // cells)]
    env.log.info("%d scheduled frames of %d cells onto queue %d with %d reserved cells", len(first), cells, queue,
                 reserved)
    for spec in first:
        env.send(spec)
    await env.wait_for(env.sources_idle, 100_000, "scheduled frames sent")
    await fill_shared_pool(env, walkers, fill_port, shared_size)
    depth = await register(env, "DEPTH", queue)
    env.log.info("queue %d holds %d cells, free_count %d", queue, depth, env.free_count())

    # Flush with the block quiet, so that every page freed until the reads is one of the flushed frames
    uncharged_before = await register(env, "UNCHARGED_PAGES")
    allocated_before = env.allocated_pages()
    flushed_from = env.cycle()
    status, took = await flush_timed(env, queue, limit=40_000)
    uncharged = await register(env, "UNCHARGED_PAGES")
    allocated = env.allocated_pages()
    waiting = allocated - allocated_before + depth + uncharged_before
    env.log.info("flush removed %d copies: UNCHARGED_PAGES %d with %d flushed pages still allocated, DEPTH %d",
                 status["removed"], uncharged, waiting, await register(env, "DEPTH", queue))
    if status["removed"] != len(first):
        env.fail(f"flush removed {status['removed']} copies, {len(first)} were queued")

    # Report the flush time. With reclaim at its slowest share the removals wait for reclaim's input, and the
    # specification's bound leaves those cycles out; the ports do not show them, so the design's own
    # assertion checks the bound here.
    allowed = flush_allowed(len(first))
    env.log.info("flush of %d copies: FLUSH_DONE on o_irq %d cycles after its write, %d without waits for "
                 "reclaim (4 x %d + 32 after it takes effect)", len(first), took, allowed, len(first))
    if uncharged < waiting - 1:
        env.defer(f"UNCHARGED_PAGES {uncharged} after the flush of {depth} cells, of which {waiting} pages still "
                  f"wait for reclaim, read after the flush written from cycle {flushed_from} on")

    # Best effort keeps the walkers busy among the other ports while the flushed pages wait for reclaim
    background = Background(env, walkers, walkers, lengths=(64, 1024))
    background.start()

    # Refill the queue within its reservation while the flushed pages wait for slow reclaim
    stall_before = await register(env, "STALL_CYCLES")
    dry_before = env.counters()["dry_stall"]
    refill = [env.forwarding.unicast(rng.choice(walkers), port, cells * CELL_BYTES - 7, class_id=SCHEDULED)
              for _ in range((reserved - 60) // cells)]
    taken = []
    env.model.frame_listeners.append(lambda frame: frame.user.port_map == 1 << port and taken.append(frame))
    for spec in refill:
        env.send(spec)

    # Sample the free pages until every refill frame has been taken, which the background never lets the sources be
    lowest = env.geometry.num_pages
    waited = 0
    while len(taken) < len(refill):
        lowest = min(lowest, env.free_count())
        await env.cycles(8)
        waited += 8
        if waited > 200_000:
            env.fail(f"{len(taken)} of {len(refill)} refill frames taken after {waited} cycles")
    await env.cycles(2_000)
    background.stop()
    stall = await register(env, "STALL_CYCLES")
    dry = env.counters()["dry_stall"] - dry_before
    env.log.info("refill of %d frames done: lowest free_count %d, STALL_CYCLES %d to %d, %d cycles with a cell "
                 "waiting and no bank offering a page", len(refill), lowest, stall_before, stall, dry)
    await compare_accounts(env, "after the refill", queues=[queue])

    await back_to_zero(env, "flush of a reserved queue", limit=400_000)
    refused, lost = scheduled_losses(env, {queue}, len(refill))
    if refused or lost:
        env.fail(f"{len(refused)} refill copies refused and {lost} not sent whole, all within the reservation")
    env.finish()


@cocotb.test()
async def jumbo_discards(dut):
    env = ErrorsEnv(dut, watchdog=2_000_000)
    await env.start()
    geometry = env.geometry
    ports = geometry.num_ports
    rng = env.rng

    # Scheduled queues with room for a jumbo frame each, and a full shared pool
    reserved = 300
    shared_size = 2048
    reservations = {queue_of(port, SCHEDULED): reserved for port in range(ports)}
    await apply_settings(env, settings_with(env, reservations=reservations, shared_size=shared_size,
                                            profiles=EAGER))
    env.scheduler.enabled = True
    fill_port = 0
    hold_ports(env, [fill_port])
    await fill_shared_pool(env, list(range(1, ports)), fill_port, shared_size)

    # Every port sends a jumbo frame at once, with a tkeep gap in the middle or the error bit at its end
    length = 9000
    good = []
    for round_number, cause in enumerate(["tkeep gap", "error bit", "tkeep gap"]):
        env.log.info("round %d: a %d-byte frame with a %s from every port at once", round_number, length, cause)
        before = env.model.stats.get("discarded", 0)
        for src in range(ports):
            dst = (src + 1 + round_number) % ports
            spec = env.forwarding.unicast(src, dst, length, class_id=SCHEDULED)
            if cause == "tkeep gap":
                keep, beat = keep_gap(rng, length)
                while not 20 <= beat < length // 8 - 20:
                    keep, beat = keep_gap(rng, length)
                spec.keep = keep
            else:
                spec.error = True
            env.send(spec)
        await env.wait_for(env.sources_idle, 60_000, "jumbo frames sent")

        # A scheduled frame within the reservation after each jumbo, which must leave whole
        for src in range(ports):
            spec = env.forwarding.unicast(src, (src + 2) % ports, rng.randint(65, 1500), class_id=SCHEDULED)
            good.append(spec)
            env.send(spec)
        await env.wait_for(env.sources_idle, 60_000, "scheduled frames sent")
        await env.cycles(1_000)
        discarded = env.model.stats.get("discarded", 0) - before
        env.log.info("round %d: %d frames discarded, free_count %d", round_number, discarded, env.free_count())
        if discarded != ports:
            env.fail(f"round {round_number}: {discarded} of {ports} jumbo frames discarded")
        watched = [queue_of(port, SCHEDULED) for port in range(ports)]
        await compare_accounts(env, f"round {round_number}",
                               queues=watched + [queue_of(fill_port, 0), queue_of(fill_port, 1)])

    await back_to_zero(env, "jumbo discards")
    refused, lost = scheduled_losses(env, set(reservations), len(good))
    if refused or lost:
        env.fail(f"{len(refused)} scheduled copies refused and {lost} not sent whole, all within the reservation")
    env.finish()


@cocotb.test()
async def refused_copy_charged(dut):
    env = ErrorsEnv(dut, watchdog=1_500_000)
    await env.start()
    src = 0
    shared_port = 1
    reserved_port = 2
    fill_port = 4
    shared_queue = queue_of(shared_port, SCHEDULED)
    reserved_queue = queue_of(reserved_port, SCHEDULED)
    limit = 40
    cells = 100

    # Class 7 with alpha 8 and a reservation on one port only, so the copy on the other port is charged to the
    # shared pool and meets the ingress limit of its source
    shared_size = 2048
    profiles = dict(EAGER)
    profiles[SCHEDULED] = scheduled_profile(green_shift=3)
    await apply_settings(env, settings_with(env, reservations={reserved_queue: 256}, shared_size=shared_size,
                                            profiles=profiles, ingress_limit={src: limit}))
    env.scheduler.enabled = True
    charge_port = 3
    hold_ports(env, [fill_port, charge_port, shared_port, reserved_port])
    # Fill the pool to 85% only, because a copy admitted at its first cell needs room under the threshold
    await fill_shared_pool(env, [3, 4, 5], fill_port, shared_size, share=0.85)

    # Two cells below the ingress limit of the source, on a held queue
    for _ in range((limit - 2) // 2):
        env.send(env.forwarding.unicast(src, charge_port, 2 * CELL_BYTES, class_id=0))
    await env.wait_for(env.sources_idle, 20_000, "charging frames sent")
    await env.cycles(300)
    charged = await register(env, "INGRESS_SHARED", src)
    env.log.info("INGRESS_SHARED of port %d: %d against a limit of %d", src, charged, limit)

    # The copy on the shared queue is refused at its third cell and stays charged for every later one
    env.set_ingress_gaps(0.25, [src])
    spec = env.forwarding.frame(src, 1 << shared_port | 1 << reserved_port, cells * CELL_BYTES - 11,
                                class_id=SCHEDULED, cut_through=True)
    env.send(spec)
    await env.wait_for(lambda: env.model.rx[src] is not None and env.model.rx[src].cells_seen >= 8, 20_000,
                       "first cells written", step=4)
    frame = env.model.rx[src]
    refused = [copy for copy in frame.copies if copy.refused_cell is not None]
    env.log.info("cut-through frame of %d cells: copies %s", cells,
                 [(copy.queue, copy.refused_cell, copy.reason) for copy in frame.copies])
    if not frame.cut_through or len(refused) != 1 or refused[0].queue != shared_queue:
        env.fail(f"the shared copy was not refused by the ingress limit at an early cell: verdicts "
                 f"{[(copy.queue, copy.verdict.value, copy.open_cell) for copy in frame.copies]}")
    readings = []
    outside = []
    while env.model.rx[src] is frame:
        depth, low, high = await depth_within_model(env, shared_queue)
        readings.append((frame.cells_seen, depth))
        if not low <= depth <= high:
            outside.append(f"{depth} with {frame.cells_seen} cells seen, model {low} to {high}")
        await env.cycles(200)
    env.log.info("DEPTH of the refused copy's queue while the frame was written (cells seen, DEPTH): %s", readings)
    if outside:
        env.defer(f"DEPTH of queue {shared_queue}, whose copy was refused at cell {refused[0].refused_cell}, outside "
                  f"the model in {len(outside)} of {len(readings)} reads while the frame was written, first "
                  f"{outside[0]}")

    # The scheduled copy leaves first, the refused one still pays for the whole frame
    env.set_ingress_gaps(1.0, [src])
    await env.wait_for(lambda: env.model.rx[src] is None, 20_000, "frame written")
    hold_ports(env, [fill_port, charge_port, shared_port])
    await env.wait_for(lambda: any(d.copy.frame is frame for d in env.model.deliveries), 20_000,
                       "scheduled copy sent")
    await compare_accounts(env, "refused copy still queued", queues=[shared_queue, reserved_queue])
    depth = await register(env, "DEPTH", shared_queue)
    env.log.info("after the frame: DEPTH %d of queue %d, model %s", depth, shared_queue,
                 env.model.depth(shared_queue))
    if depth != cells:
        env.defer(f"DEPTH of queue {shared_queue} {depth} with its refused copy queued, expected the {cells} cells "
                  f"of the frame")

    await back_to_zero(env, "refused cut-through copy")
    cut = [d for d in copies_on(env, {shared_queue}, whole=False) if d.copy.frame is frame]
    if len(cut) != 1 or not cut[0].abort or cut[0].length != refused[0].refused_cell * CELL_BYTES:
        env.fail("the refused copy did not leave cut short with abort")
    if len([d for d in copies_on(env, {reserved_queue}) if d.copy.frame is frame]) != 1:
        env.fail("the scheduled copy did not leave whole")
    env.log.info("%d cells charged to refused copies without a decision",
                 env.model.stats.get("refused_cells_charged", 0))
    env.finish()


@cocotb.test()
async def flush_stops_writer(dut):
    env = ErrorsEnv(dut, watchdog=1_500_000)
    await env.start()
    src = 0
    fill_port = 4
    cells = 200

    shared_size = 2048
    reservations = {queue_of(port, SCHEDULED): 256 for port in (1, 2, 3)}
    await apply_settings(env, settings_with(env, reservations=reservations, shared_size=shared_size,
                                            profiles=EAGER))
    env.scheduler.enabled = True
    hold_ports(env, [fill_port])
    await fill_shared_pool(env, [3, 5], fill_port, shared_size)

    # A lone copy flushed in mid-write, then a frame of two copies flushed one after the other
    cases = [("lone copy", [1]), ("two copies", [2, 3])]
    for label, destinations in cases:
        hold_ports(env, [fill_port] + destinations)
        env.set_ingress_gaps(0.3, [src])
        port_map = sum(1 << port for port in destinations)
        spec = env.forwarding.frame(src, port_map, cells * CELL_BYTES - 9, class_id=SCHEDULED, cut_through=True)
        env.send(spec)
        await env.wait_for(lambda: env.model.rx[src] is not None and env.model.rx[src].cells_seen >= 16, 20_000,
                           "first cells written", step=4)
        frame = env.model.rx[src]
        env.log.info("%s: cut-through frame of %d cells to ports %s", label, cells, destinations)
        for number, port in enumerate(destinations):
            queue = queue_of(port, SCHEDULED)
            await flush(env, queue)
            done = env.cycle()
            await env.cycles(done + cut_return_cycles(env.geometry, "flush") - env.cycle())
            await cut_charges(env, label, [queue], f"{cut_return_cycles(env.geometry, 'flush')} cycles after the "
                              f"flush of queue {queue} was done")
            await env.cycles(done + 64 - env.cycle())
            allocs = env.counters()["allocs"]
            seen = frame.cells_seen
            await env.cycles(600)
            stored = env.counters()["allocs"] - allocs
            last = number == len(destinations) - 1
            env.log.info("%s: queue %d flushed at cell %d, %d pages allocated in the next 600 cycles, writer %s",
                         label, queue, seen, stored, "stopped" if frame.writer_stopped else "active")
            if env.model.rx[src] is not frame:
                env.fail(f"{label}: the frame ended before the case was reached")
            if last and stored:
                env.defer(f"{label}: {stored} pages allocated after the last copy was flushed at cell {seen}")
            if not last and not stored:
                env.fail(f"{label}: the writer stopped with a copy still queued")
        # The removed copies hold no charge while the stopped writer takes the rest of the frame
        flushed = [queue_of(port, SCHEDULED) for port in destinations]
        await compare_accounts(env, f"{label}, writer stopped", queues=flushed)
        kept = await cut_charges(env, label, flushed, "writer stopped")
        if env.model.rx[src] is not frame:
            env.fail(f"{label}: the frame ended before the charges of the removed copies were read")

        # Hold the frame just before its last beat, where no charge may have come back
        allocs = env.counters()["allocs"]
        env.set_ingress_gaps(1.0, [src])
        await pause_at(env, spec, cells - 1)
        await env.cycles(64)
        held = await cut_charges(env, label, flushed, "before the last beat")
        if env.model.rx[src] is not frame:
            env.fail(f"{label}: the frame ended before the charges were read at its last cell")
        if held != kept:
            env.defer(f"{label}: DEPTH of the flushed queues {held} before the last beat, {kept} once the writer "
                      f"stopped")

        # The writer ends with the last beat, the charges come back, and the pages written go back
        env.resume(spec)
        await env.wait_for(lambda: env.model.rx[src] is None, 40_000, "rest of the frame taken", step=16)
        stored = env.counters()["allocs"] - allocs
        env.log.info("%s: %d pages allocated for the rest of the frame", label, stored)
        if stored:
            env.defer(f"{label}: {stored} pages allocated for the rest of a frame with no copy")
        await compare_accounts(env, f"{label}, frame dropped",
                               queues=flushed + [queue_of(fill_port, 0), queue_of(fill_port, 1)])
        for queue in flushed:
            depth = await register(env, "DEPTH", queue)
            if depth:
                env.defer(f"{label}: DEPTH of flushed queue {queue} reads {depth} after the writer ended")
        if any(d.copy.frame is frame for d in env.model.deliveries):
            env.fail(f"{label}: a flushed copy left its port")

    await back_to_zero(env, "flush of the last copy")
    env.finish()


@cocotb.test()
async def automatic_sweep(dut):
    env = ErrorsEnv(dut, watchdog=2_000_000)
    await env.start()
    await env.setting("SCRUB_INTERVAL", 0)
    fill_port = 3
    broken_port = 4
    shared_size = 2048
    reservations = {queue_of(port, SCHEDULED): 256 for port in (broken_port, 5)}
    await apply_settings(env, settings_with(env, reservations=reservations, shared_size=shared_size,
                                            profiles=EAGER))
    env.scheduler.enabled = True
    response = await registers(env).write_address(SWEEP_AUTO, 1)
    readback = await registers(env).read_address(SWEEP_AUTO)
    env.log.info("SWEEP_AUTO written with ENABLE, reads 0x%x, error %d", readback.data, int(response.error))
    if response.error or readback.error or readback.data != 1:
        env.defer(f"SWEEP_AUTO write error {response.error}, read 0x{readback.data:x} error {readback.error}")
    hold_ports(env, [fill_port])
    await fill_shared_pool(env, [0, 2, 5], fill_port, shared_size)
    await env.clear_irqs()

    # A lone walker stops on an uncorrectable link, with the full pool's frames of the old epoch still queued
    spec, pages, frame = await env.injected_frame(1, [broken_port], 12, 3, class_id=SCHEDULED, held=[fill_port])
    leaked = await env.release_broken(frame, [broken_port], held=[fill_port])
    status = await env.fields("SWEEP_STATUS")
    env.log.info("walk stopped, %d pages left behind, SWEEP_STATUS %s", len(leaked), status)
    if not status["BUSY"]:
        # Start it by hand, so that the accounts of the stranded pages are still checked
        env.defer(f"no sweep started by the block after the walk stopped, SWEEP_STATUS {status}")
        await env.write("SWEEP_CTRL", 1)
        status = await env.fields("SWEEP_STATUS")
        env.log.info("sweep started by the test, SWEEP_STATUS %s", status)
    record = env.ledger.sweep_start(env.cycle())
    if status["EPOCH"] != env.ledger.epoch:
        env.fail(f"SWEEP_STATUS.EPOCH {status['EPOCH']} while the sweep waits, expected {env.ledger.epoch}")

    # The stranded pages count in U while the sweep waits for the old frames
    await compare_accounts(env, "sweep waiting")
    uncharged = await env.read("UNCHARGED_PAGES")
    if uncharged != len(leaked):
        env.defer(f"UNCHARGED_PAGES {uncharged} while the sweep waits, {len(leaked)} pages left behind the link")

    # The old frames leave, the sweep frees the stranded pages
    hold_ports(env, [])
    start = env.cycle()
    while (status := await env.fields("SWEEP_STATUS"))["BUSY"]:
        if env.cycle() - start > 200_000:
            env.fail(f"sweep still busy {env.cycle() - start} cycles after the old frames were released")
        await env.cycles(256)
    await env.cycles(64)
    env.catch_up()
    env.ledger.sweep_end(env.cycle(), blocked=False)
    env.log.info("sweep done after %d cycles: %s, %d of %d pages freed", env.cycle() - start, status,
                 len(record.freed), len(record.expected))
    if not status["DONE"] or status["FREED"] != len(leaked):
        env.fail(f"sweep ended with {status}, {len(leaked)} pages were left behind the link")
    await env.expect_irqs(["SWEEP_DONE", "WALK_UNCORRECTABLE"])
    await env.check_pages("after the automatic sweep", 0)
    await back_to_zero(env, "automatic sweep")
    env.finish()


async def page_total(env, label):
    """Compare the allocated pages of the observation nets, the ledger and FREE_PAGES, and return their count."""
    env.catch_up()
    seen = env.allocated_pages()
    ledger = len(env.ledger.allocated)
    free = await register(env, "FREE_PAGES")
    env.log.info("%s: %d pages allocated, ledger %d, FREE_PAGES %d", label, seen, ledger, free)
    if seen != ledger or free != env.geometry.num_pages - seen:
        env.defer(f"{label}: free_count shows {seen} pages allocated, the ledger {ledger}, FREE_PAGES {free}")
    return seen


async def broken_while_writing(env, label, src, destinations, cells, at, paused_at):
    """A cut-through frame whose link at cell ``at`` is broken while its writer is active, with the source
    stopped at cell ``paused_at`` once the walks have stopped. Return the pages left for the sweep."""
    queues = [queue_of(port, SCHEDULED) for port in destinations]
    spec = env.forwarding.frame(src, sum(1 << port for port in destinations), cells * CELL_BYTES - 21,
                                class_id=SCHEDULED, cut_through=True)
    mark = len(env.pages.alloc_log)
    broken_before = env.model.stats.get("delivered_broken", 0)

    # Stop after cell at, arm the next chain write, and let the frame go on to cell paused_at
    await env.send_held_at(spec, at + 1)
    injection = Injection("chain", True)
    await env.arm(injection)
    env.model.break_chain(spec.stream, at + 1, len(destinations))
    env.resume(spec)
    frame = await pause_at(env, spec, paused_at)
    await env.wait_fired(injection)
    await env.wait_for(lambda: env.model.stats.get("delivered_broken", 0) >= broken_before + len(destinations),
                       20_000, "broken copies ended")
    env.log.info("%s: walks stopped at cell %d, writer stopped at cell %s, source held at cell %d of %d", label, at,
                 frame.stop_cell, frame.cells_seen, cells)

    # Check that the writer stopped with its last copy, storing only the cells already on their way
    await env.cycles(SOURCE_SETTLE)
    stored = len(env.pages.alloc_log) - mark
    env.log.info("%s: %d pages allocated for the frame once the walks stopped", label, stored)
    if not frame.writer_stopped:
        env.fail(f"{label}: the model did not stop the writer when the last walk ended")
    if not at + 2 <= stored <= frame.stop_cell + CELLS_ON_THE_WAY or stored >= frame.cells_seen:
        env.defer(f"{label}: {stored} pages allocated with the writer stopped at cell {frame.stop_cell} and the "
                  f"source held at cell {frame.cells_seen}, expected {at + 2} to {frame.stop_cell + CELLS_ON_THE_WAY}")

    # A lone walker raises its finish once its last free has passed the free port, so its cut is timed from the
    # later of its last beat and that free. Walkers that were not lone raise it by their last beat.
    ends = [delivery for delivery in env.model.deliveries if delivery.copy.frame is frame]
    if len(ends) != len(destinations):
        env.fail(f"{label}: {len(ends)} of the {len(destinations)} broken copies seen leaving")
    request = max(delivery.last_cycle for delivery in ends)
    if len(destinations) == 1:
        behind = set(page for _, page in env.pages.alloc_log[mark + 1:mark + at])
        freed = {page: cycle for cycle, source, page in env.pages.free_log
                 if source == destinations[0] and page in behind}
        if not behind <= set(freed):
            env.defer(f"{label}: the lone walker freed {len(freed)} of the {len(behind)} pages behind it")
        request = max([request] + list(freed.values()))
    env.model.walker_finished(frame, request)
    due = request + cut_return_cycles(env.geometry, "walker")
    await env.cycles(due - env.cycle())

    # Writer still active: each copy returned every charge at its cut
    await compare_accounts(env, f"{label}, walks stopped", queues=queues)
    uncharged = await env.read("UNCHARGED_PAGES")
    allocated = await page_total(env, f"{label}, walks stopped")
    env.log.info("%s: UNCHARGED_PAGES %d with %d pages allocated and the writer active", label, uncharged, allocated)
    for queue in queues:
        depth = await register(env, "DEPTH", queue)
        band = env.model.depth(queue)
        env.log.info("%s: DEPTH of queue %d reads %d with the writer active, %d cycles after the cut's time, model %d "
                     "to %d", label, queue, depth, env.cycle() - due, band.low, band.high)
        if depth or not band.low <= depth <= band.high:
            env.defer(f"{label}: DEPTH of queue {queue} reads {depth} with the writer active, model {band.low} to "
                      f"{band.high}, where the copy that ended at the broken link returned every charge at its cut")

    # Let the rest of the frame go, which is taken and dropped without a page
    env.resume(spec)
    await env.wait_for(env.sources_idle, 20_000, "frame sent")
    await env.cycles(2_000)
    env.catch_up()
    pages = [page for _, page in env.pages.alloc_log[mark:]]
    env.log.info("%s: %d pages allocated for the frame of %d cells once its last beat was taken", label, len(pages),
                 cells)
    if len(pages) != stored:
        env.defer(f"{label}: {len(pages) - stored} pages allocated for the frame after its writer stopped at "
                  f"{stored} pages")

    # Check the returned charges, and the pages past the link that count as uncharged until the sweep
    await compare_accounts(env, f"{label}, writer ended")
    await page_total(env, f"{label}, writer ended")
    for queue in queues:
        depth = await register(env, "DEPTH", queue)
        if depth:
            env.defer(f"{label}: DEPTH of queue {queue} reads {depth} after the writer ended")
    broken = env.ledger.break_frame(pages, at, len(destinations))
    leaked = env.ledger.settle(broken, env.cycle())
    env.log.info("%s: %d of %d pages left for the sweep", label, len(leaked), len(pages))
    return leaked


@cocotb.test()
async def broken_before_length(dut):
    env = ErrorsEnv(dut, watchdog=1_500_000)
    await env.start()
    await env.setting("SCRUB_INTERVAL", 0)
    reservations = {queue_of(port, SCHEDULED): 256 for port in (2, 3, 4)}
    await apply_settings(env, settings_with(env, reservations=reservations, shared_size=2048))
    env.scheduler.enabled = True

    # Two copies, whose frame reclaim releases, then a lone walker that frees behind it
    for label, destinations in (("two copies", [2, 3]), ("lone walker", [4])):
        leaked = await broken_while_writing(env, label, 1, destinations, 60, 5, 30)
        await env.check_pages(f"{label}, before the sweep", len(leaked))
        await env.sweep(f"{label}, recovery")
        await env.check_pages(f"{label}, after the sweep", 0)
        for port in destinations:
            depth = await register(env, "DEPTH", queue_of(port, SCHEDULED))
            if depth:
                env.defer(f"{label}: DEPTH of queue {queue_of(port, SCHEDULED)} reads {depth} after the sweep")
        env.model.check_idle()
        await compare_accounts(env, f"{label}, after the sweep")

    await back_to_zero(env, "broken before the length was known")
    env.finish()


@cocotb.test()
async def multicast_under_overload(dut):
    env = TopEnv(dut, watchdog=3_000_000)
    await env.start()
    ports = env.geometry.num_ports
    rng = env.rng
    forwarding = env.forwarding
    run_cycles = 20_000
    first_beat_limit = 20
    gate_period = 1000
    gate_open = 300
    hot = list(range(max(1, ports // 4)))
    cold = [port for port in range(ports) if port not in hot]

    # The overload set-up, with class 7 reserved on the ports that best effort does not aim at
    reservations = {queue_of(port, SCHEDULED): 192 for port in cold}
    limits = {port: 160 for port in range(ports)}
    await apply_settings(env, settings_with(env, shared_size=2048, reservations=reservations, ingress_limit=limits))
    scheduler = env.scheduler
    start = env.cycle() + 50
    windows = [(start + period, start + period + gate_open) for period in range(0, 2 * run_cycles, gate_period)]
    scheduler.gates = Gates({SCHEDULED: windows}, always=range(6))
    scheduler.pace = True
    scheduler.idle_only = True
    scheduler.enabled = True

    latencies = []
    env.tx_listeners.append(lambda d: d.grant.idle and d.copy.class_id == SCHEDULED
                            and latencies.append(d.first_cycle - d.grant.cycle))
    reserved_copies = [0]

    # Every fourth frame is a class 7 multicast to a reserved queue and a hot port's queue without one
    def make_frame(port, number):
        if number % 4 == 0:
            reserved_copies[0] += 1
            port_map = 1 << rng.choice(cold) | 1 << rng.choice(hot)
            return forwarding.frame(port, port_map, rng.randint(64, 256), class_id=SCHEDULED)
        return forwarding.unicast(port, rng.choice(hot), rng.randint(64, 1518), class_id=rng.randrange(6))

    env.log.info("overload: %d ports at line rate for %d cycles, best effort onto ports %s, class 7 multicast "
                 "to one of ports %s with 192 reserved cells and one of the hot ports", ports, run_cycles, hot, cold)
    lost = await env.line_rate(make_frame, frames=None, until=start + run_cycles)
    scheduler.pace = False
    scheduler.idle_only = False
    scheduler.gates = Gates(always=range(8))
    await back_to_zero(env, "multicast under overload", limit=300_000)

    refused, missing = scheduled_losses(env, set(reservations), reserved_copies[0])
    near = [d for d in copies_on(env, set(reservations)) if d.copy.verdict is not Verdict.ADMIT]
    shared_sent = len(copies_on(env, {queue_of(port, SCHEDULED) for port in hot}))
    worst = max(latencies, default=None)
    stats = env.model.stats
    env.log.info("scheduled loss within the reservation: %d of %d copies (%d refused); %d copies on the hot "
                 "ports' class 7 queues sent, %d best-effort copies refused", missing, reserved_copies[0],
                 len(refused), shared_sent, stats.get("copies_refused", 0) + stats.get("copies_refused_either", 0))
    env.log.info("worst scheduled first beat: %s cycles over %d grants at idle ports (limit %d)", worst,
                 len(latencies), first_beat_limit)
    if lost:
        env.fail(f"{lost} frames lost to MAC FIFO overflow")
    if refused or missing or near:
        env.fail(f"scheduled copies within the reservation: {missing} lost, {len(refused)} refused, {len(near)} "
                 f"near the reservation")
    if not latencies or worst > first_beat_limit:
        env.fail(f"scheduled first beat {worst} cycles after its grant")


@pytest.mark.parametrize("which", ["small"])
def test_top_flush_reserved_queue(which):
    run_top(which, __file__, "flush_reserved_queue")


@pytest.mark.parametrize("which", ["small"])
def test_top_jumbo_discards(which):
    run_top(which, __file__, "jumbo_discards")


@pytest.mark.parametrize("which", ["small"])
def test_top_refused_copy_charged(which):
    run_top(which, __file__, "refused_copy_charged")


@pytest.mark.parametrize("which", ["small"])
def test_top_flush_stops_writer(which):
    run_top(which, __file__, "flush_stops_writer")


@pytest.mark.parametrize("which", ["small"])
def test_top_automatic_sweep(which):
    run_top(which, __file__, "automatic_sweep")


@pytest.mark.parametrize("which", ["small"])
def test_top_broken_before_length(which):
    run_top(which, __file__, "broken_before_length")


@pytest.mark.parametrize("which", ["large"])
def test_top_multicast_under_overload(which):
    run_top(which, __file__, "multicast_under_overload")
