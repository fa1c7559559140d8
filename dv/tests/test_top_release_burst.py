# Burst of released frames at the frame state's readers' port

import sys
from pathlib import Path

import cocotb
from cocotb.triggers import RisingEdge

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

from model import FLUSH_EFFECT_CYCLES, ClassProfile, queue_of  # noqa: E402
from model.admission import SHARED_USE_DELAY  # noqa: E402
from model.geometry import BEAT_BYTES, CELL_BYTES, COMMIT_MARGIN, NUM_CLASSES, cells_of  # noqa: E402
from tb.admission import apply_settings, check_idle_accounts, hold_ports, register, settings_with  # noqa: E402
from tb.bench import run_top  # noqa: E402
from tb.burst import EgressHold, ReleaseAccounts  # noqa: E402
from tb.errors import ErrorsEnv  # noqa: E402
from tb.flush import IRQ_FLUSH_DONE, check_flushed, flush, hold_queues, wait_flush, write_flush  # noqa: E402

HUB = 0
HUB_PARTNER = 1
FLUSH_PORT = 2
WALKER_CLASS = 0
HUB_CLASS = 1
WALKER_CELLS = 32
UNREAD_CELLS = 1
FLUSH_FRAMES = 128
FLUSH_BYTES = 60
FILL_CLASSES = (3, 4)
FILL_CELLS = 8
FILL_SHARE = 1.25
SCHEDULED = 7
FASTEST_RECLAIM = 1
READ_LIMIT = 2_000
SETTLE_CYCLES = 64
READERS_PART_READ = 3
READERS_WATCH = 200


def release_bound(geometry):
    """Cycles from a released frame's last charges reaching admission to its pages counting in U, the gap G of the
    interface specification (Pages that no copy pays for)."""
    ports = geometry.num_ports
    return ports + 9 + -(-(ports + 2) // 2)


def reads_by_port(env, mark):
    counts = [0] * env.geometry.num_ports
    for _, port, _ in env.pages.read_log[mark:]:
        counts[port] += 1
    return counts


async def settled_reads(env, mark, what, limit=4_000):
    """Data reads of each walker since a mark, once none has read for a while."""
    last = None
    waited = 0
    while True:
        counts = reads_by_port(env, mark)
        if counts == last:
            return counts
        if waited > limit:
            env.fail(f"walkers still reading {limit} cycles after {what}")
        last = counts
        await env.cycles(SETTLE_CYCLES)
        waited += SETTLE_CYCLES


def walker_frame(env, port):
    """The frame whose last reference the walker of a port ends. Its other copy waits on a held queue of another
    port until it is flushed, so that the walker is not lone at its grant."""
    ports = env.geometry.num_ports
    if port == HUB:
        port_map, class_id = 1 << HUB | 1 << HUB_PARTNER, HUB_CLASS
    else:
        port_map, class_id = 1 << port | 1 << HUB, WALKER_CLASS
    return env.forwarding.frame((port + 5) % ports, port_map, WALKER_CELLS * CELL_BYTES - 5, class_id=class_id)


async def fill_shared_pool(env, queues, shared_size):
    """Best effort with alpha 8 onto held queues, more than the pool, so that the thresholds refuse the rest."""
    ports = env.geometry.num_ports
    frames = int(shared_size * FILL_SHARE) // FILL_CELLS
    env.log.info("fill the shared pool of %d pages: %d frames of %d cells to %d queues", shared_size, frames,
                 FILL_CELLS, len(queues))
    for number in range(frames):
        port, class_id = divmod(queues[number % len(queues)], NUM_CLASSES)
        env.send(env.forwarding.unicast(number % ports, port, FILL_CELLS * CELL_BYTES - 3, class_id=class_id))
    await env.wait_for(env.sources_idle, 80 * frames + 20_000, "fill frames sent")
    await env.cycles(300)
    shared = await register(env, "SHARED_USE") & 0xFFFF
    env.log.info("shared pool filled: SHARED_USE %d of %d, free_count %d", shared, shared_size, env.free_count())


def check_reading(env, reading, label):
    if reading.low <= reading.value <= reading.high:
        return True
    env.defer(f"{label}: {reading.describe()}")
    return False


@cocotb.test()
async def release_burst_distinct_frames(dut):
    """Every walker, let go in one cycle with its last cell unread, and a running flush end the last references of
    distinct shared frames, with the shared pool full of best effort and a reservation unused."""
    env = ErrorsEnv(dut, watchdog=600_000)
    await env.start()
    geometry = env.geometry
    ports = geometry.num_ports

    # Set the fastest reclaim, a small shared pool and a reservation of the rest for an idle scheduled queue
    await env.setting("RECLAIM_SHARE", FASTEST_RECLAIM)
    shared_size = geometry.num_pages // 4
    reserved = geometry.num_pages - COMMIT_MARGIN - shared_size
    reserved_queue = queue_of(ports - 1, SCHEDULED)
    profiles = {class_id: ClassProfile(green_shift=3) for class_id in FILL_CLASSES}
    profiles[SCHEDULED] = ClassProfile(scheduled=True, overflow=False)
    await apply_settings(env, settings_with(env, reservations={reserved_queue: reserved}, shared_size=shared_size,
                                            profiles=profiles))
    env.scheduler.enabled = True
    hold_ports(env, range(ports))

    # Queue the walkers' frames and the frames for the flush, then fill the pool
    walkers = [walker_frame(env, port) for port in range(ports)]
    for spec in walkers:
        env.send(spec)
    flushed_queue = queue_of(FLUSH_PORT, HUB_CLASS)
    for number in range(FLUSH_FRAMES):
        env.send(env.forwarding.frame(number % ports, 1 << FLUSH_PORT | 1 << HUB_PARTNER, FLUSH_BYTES,
                                      class_id=HUB_CLASS))
    await env.wait_for(env.sources_idle, 100_000, "walker and flush frames sent")
    await env.cycles(400)
    env.log.info("%d walker frames of %d cells and %d one-cell frames for the flush queued", ports, WALKER_CELLS,
                 FLUSH_FRAMES)
    fill_queues = [queue_of(port, class_id) for port in range(ports) for class_id in FILL_CLASSES]
    early_queues = [queue_of(HUB, WALKER_CLASS), queue_of(HUB_PARTNER, HUB_CLASS)]
    hold_queues(env, early_queues + [flushed_queue] + fill_queues)
    await fill_shared_pool(env, fill_queues, shared_size)

    # Grant every walker's copy while its other copy is queued, and hold it at its first beat
    bound = release_bound(geometry)
    cell_beats = CELL_BYTES // BEAT_BYTES
    egress = EgressHold(env, range(ports))
    await egress.take()
    for port in range(ports):
        egress.stop_after(port, 0)
    reads_from = len(env.pages.read_log)
    frees_before = len(env.pages.free_log)
    hold_ports(env, [])
    await egress.wait_holding(5_000, "every walker at its first beat")
    ahead = await settled_reads(env, reads_from, "the first beats")
    for port in range(ports):
        grants = env.model.grants[port]
        wanted = HUB_CLASS if port == HUB else WALKER_CLASS
        if len(grants) != 1 or grants[0].class_id != wanted:
            env.fail(f"port {port}: grants {[(g.class_id, g.cycle) for g in grants]}, expected one of class {wanted}")
    env.log.info("walkers hold their first beats with %s cells read", ahead)

    # Take beats until each walker has read all but its last cell, so that none of them has finished
    for port in range(ports):
        if ahead[port] >= WALKER_CELLS - UNREAD_CELLS:
            env.fail(f"port {port}: the walker read {ahead[port]} of {WALKER_CELLS} cells with no beat taken")
        egress.stop_after(port, (WALKER_CELLS - UNREAD_CELLS - ahead[port]) * cell_beats)
    await egress.wait_holding(5_000, "every walker at its stop")
    read = await settled_reads(env, reads_from, "the stops")
    unfinished = [port for port in range(ports) if read[port] < WALKER_CELLS]
    env.log.info("walkers hold with %s beats taken and %s cells read", [egress.taken(port) for port in range(ports)],
                 read)
    if len(unfinished) != ports:
        env.fail(f"walkers of ports {sorted(set(range(ports)) - set(unfinished))} read their whole frame while held")

    # Remove the other copies, which leaves each walker's copy and each flushed queue's copy the last reference
    _, status = await flush(env, early_queues[0])
    if status["removed"] != ports - 1:
        env.fail(f"flush of the hub's queue removed {status['removed']} copies, expected {ports - 1}")
    _, status = await flush(env, early_queues[1])
    if status["removed"] != FLUSH_FRAMES + 1:
        env.fail(f"flush of the partner's queue removed {status['removed']} copies, expected {FLUSH_FRAMES + 1}")

    # Check that no walker read on while held, and that no frame of theirs was released by the flushes
    if reads_by_port(env, reads_from) != read:
        env.fail(f"walkers read {reads_by_port(env, reads_from)} cells by the end of the flushes, {read} before")
    walker_pages = {page for _, _, page in env.pages.read_log[reads_from:]}
    freed_early = [entry for entry in env.pages.free_log[frees_before:] if entry[2] in walker_pages]
    if freed_early:
        env.fail(f"{len(freed_early)} pages of the walkers' frames freed before the walkers were let go, first "
                 f"{freed_early[0]}")

    # Let every walker go in the first cycle by which the last flush has surely taken effect
    accounts = ReleaseAccounts(env, bound)
    await register(env, "IRQ_STATUS", value=IRQ_FLUSH_DONE)
    await register(env, "IRQ_ENABLE", value=IRQ_FLUSH_DONE)
    raised = []

    async def watch_irq():
        await RisingEdge(dut.o_irq)
        raised.append(env.cycle())

    # Record the operations of the frame state's readers' port around the burst, for the log
    operations = []
    readers_access = env.top.u_queue.u_frame_state.access_read

    async def watch_readers(cycles):
        for _ in range(cycles):
            await env.edge
            value = readers_access.value
            if value.is_resolvable and int(value) >> READERS_PART_READ & 1:
                operations.append(env.cycle())

    cocotb.start_soon(watch_irq())
    cocotb.start_soon(watch_readers(READERS_WATCH))
    access, written = await write_flush(env, flushed_queue)
    burst = written + FLUSH_EFFECT_CYCLES
    await egress.let_go(burst)
    await env.wait_for(lambda: len(egress.ended) == ports, 2_000, "walker frames sent", step=1)

    # Track each walker's pages from its last beat, which returns its charges
    last_reads = [0] * ports
    pages = [set() for _ in range(ports)]
    for cycle, port, page in env.pages.read_log[reads_from:]:
        last_reads[port] = max(last_reads[port], cycle)
        pages[port].add(page)
    for port in range(ports):
        accounts.track(pages[port], egress.ended[port])
    ends = [egress.ended[port] for port in range(ports)]
    env.log.info("flush of %d copies written from cycle %d to %d, walkers let go at cycle %d", FLUSH_FRAMES, access,
                 written, burst)
    env.log.info("walkers' last data reads at %s cycles after the let-go, spread %d; last beats at %s, spread %d",
                 [cycle - burst for cycle in last_reads], max(last_reads) - min(last_reads),
                 [cycle - burst for cycle in ends], max(ends) - min(ends))
    near = [cycle - burst for cycle in operations if min(last_reads) <= cycle <= max(ends)]
    env.log.info("readers' port operations from the first last read to the last beat, %d in all, at cycles %s after "
                 "the let-go; the walkers' finishes are %d of them and the rest flush removals", len(near), near, ports)

    # Check the window. Each finish lies between the walker's last read and its last beat, the flush had surely
    # taken effect by the first of them, and with one removal a cycle at most it had copies left at the last.
    if min(last_reads) < burst:
        env.defer(f"a walker read its last cell at cycle {min(last_reads)}, before the flush surely took effect at "
                  f"cycle {burst}")
    if max(ends) - access >= FLUSH_FRAMES:
        env.defer(f"the flush of {FLUSH_FRAMES} copies may have removed them all in the {max(ends) - access} cycles "
                  f"from its access to the last beat")

    # Read the accounts back to back until the flush is done and the gap has passed after it
    readings = []
    counted_from = max(ends) + bound + SHARED_USE_DELAY
    while True:
        for name in ("UNCHARGED_PAGES", "SHARED_USE"):
            reading = await accounts.read(name)
            readings.append(reading)
            check_reading(env, reading, f"{reading.start - max(ends)} cycles after the last beat")
            env.log.info("%s, %d cycles after the last beat", reading.describe(), reading.start - max(ends))
        if raised and env.cycle() > raised[0] + bound + SHARED_USE_DELAY and readings[-2].start > counted_from:
            break
        if env.cycle() > burst + READ_LIMIT:
            env.fail(f"no FLUSH_DONE on o_irq within {READ_LIMIT} cycles of the burst")
    env.log.info("FLUSH_DONE on o_irq at cycle %d, %d cycles after the burst and %d after the write", raised[0],
                 raised[0] - burst, raised[0] - written)
    status = await wait_flush(env, flushed_queue)
    if status["removed"] != FLUSH_FRAMES:
        env.fail(f"flush of queue {flushed_queue} removed {status['removed']} copies, expected {FLUSH_FRAMES}")

    # Read them once more when the flush is known done and the gap has passed
    await env.cycles(bound + SHARED_USE_DELAY + 1)
    for name in ("UNCHARGED_PAGES", "SHARED_USE"):
        reading = await accounts.read(name)
        readings.append(reading)
        check_reading(env, reading, "after the flush")
        env.log.info("after the flush: %s", reading.describe())
    accounts.stop()
    walker_frees = [entry for entry in env.pages.free_log[frees_before:] if entry[1] < ports]
    if walker_frees:
        env.defer(f"{len(walker_frees)} pages freed by walkers that were not lone, first {walker_frees[0]}")
    outside = [reading for reading in readings if not reading.low <= reading.value <= reading.high]
    env.log.info("%d account reads, %d outside the model's band with a release gap of %d cycles", len(readings),
                 len(outside), bound)

    # Drain, and check that every account, page and counter is back where it started
    await egress.hand_back()
    hold_queues(env, [])
    hold_ports(env, [])
    await env.drain(limit=300_000)
    await check_idle_accounts(env)
    free = await register(env, "FREE_PAGES")
    if free != geometry.num_pages:
        env.fail(f"FREE_PAGES {free} once idle")
    if not env.model.reservations_set():
        env.fail("no reservation set, so the third invariant was not checked")
    await check_flushed(env, {early_queues[0]: ports - 1, early_queues[1]: FLUSH_FRAMES + 1,
                              flushed_queue: FLUSH_FRAMES})
    await env.check_clean("after the drain")
    released = ports * WALKER_CELLS + FLUSH_FRAMES * cells_of(FLUSH_BYTES)
    env.log.info("burst released %d frames of %d pages, every account zero, %d pages free; least margin of the "
                 "third invariant %d pages", ports + FLUSH_FRAMES, released, free, env.reserve_margin)
    env.finish()


def test_top_release_burst_distinct_frames():
    run_top("large", __file__, "release_burst_distinct_frames")
