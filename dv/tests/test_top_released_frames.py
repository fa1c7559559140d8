# Frames released whole, counted in the shared use

import sys
from collections import deque
from dataclasses import dataclass
from pathlib import Path

import cocotb
import pytest

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

from model import FLUSH_EFFECT_CYCLES, ClassProfile, queue_of  # noqa: E402
from model.admission import SHARED_USE_DELAY  # noqa: E402
from model.geometry import CELL_BYTES, NUM_CLASSES, cells_of  # noqa: E402
from tb.admission import apply_settings, check_idle_accounts, hold_ports, register, settings_with  # noqa: E402
from tb.bench import run_top  # noqa: E402
from tb.errors import ErrorsEnv  # noqa: E402
from tb.flush import flush_status, hold_queues, wait_flush, write_flush  # noqa: E402

SCHEDULED = 7
MULTICAST_CLASS = 2
MULTICAST_FRAMES = 10
MULTICAST_CELLS = 32
FLUSH_DELAY = 100
FLUSH_CLASS = 3
FLUSH_FRAMES = 12
FLUSH_CELLS = 32
FILL_CLASSES = (0, 1)
FILL_CELLS = 8
EAGER = {class_id: ClassProfile(green_shift=3) for class_id in FILL_CLASSES}
SLOWEST_RECLAIM = 255
RESERVED = 600
RESERVED_PORT = 5
SCHEDULED_CELLS = 3
SCHEDULED_SPACING = 150
OFFER_SPACING = 16
READ_LIMIT = 400
RECLAIM_WAIT = 4000
TAGGED_CELLS = 64
FLUSH_PORT = 3
BOUND_FLUSH_FRAMES = 40
FLUSH_START_WAIT = 32


@dataclass
class Sample:
    cycle: int
    free: int
    uncharged_low: int
    uncharged_high: int
    shared_low: float
    shared_high: float
    unused: int
    unpaid: int
    parts: tuple

    def describe(self):
        allocated, pages_low, pages_high, shared_parts, reserved = self.parts
        return (f"cycle {self.cycle}: {allocated} pages allocated, frames with a queued copy {pages_low} to "
                f"{pages_high} pages, shared parts at least {shared_parts}, reserved parts at most {reserved}, "
                f"{self.unpaid} pages unpaid within the bound")


def allocated_outside(env, reservation, cycle):
    """Least U from the allocated pages: every allocated page outside the reserved parts counts in U once its last
    paying copy has ended long enough ago, and a page that several queued copies pay for in unreserved queues counts
    once more for each further copy."""
    model = env.model
    accounts = model.accounts
    reserved = sum(min(high, limit) for high, limit in zip(accounts.queue_high, reservation))
    paid = {}
    for queue, copies_by_port in enumerate(model.queues):
        if reservation[queue]:
            continue
        for copies in copies_by_port.values():
            for copy in copies:
                charge = copy.charge
                if charge is not None and charge.live and charge.sure:
                    paid.setdefault(id(copy.frame), []).append(charge.cells)
    extra = sum(sum(cells) - max(cells) for cells in paid.values())

    # Leave out the pages that only the copies of a flush running within the released-frame bound pay for, because
    # such a copy may have been removed then, and its pages can be out of both Q and U for that long
    removable = {}
    for flush in model.flushes:
        if flush.done is not None and flush.done < cycle - env.geometry.released_gap:
            continue
        for copy in flush.copies + flush.opened:
            frame = copy.frame
            removable[id(frame)] = frame.pages_high - frame.pages_low
    return env.allocated_pages() - reserved - accounts.unpaid(cycle) - sum(removable.values()) + extra


class AccountTrace:
    """The model's bands of UNCHARGED_PAGES and SHARED_USE and the free count, sampled at every edge.

    A register shows the account of one cycle of its access, and U up to SHARED_USE_DELAY cycles older, so a read
    is compared with the widest band over those cycles.
    """

    def __init__(self, env, keep=512):
        self.env = env
        self.samples = deque(maxlen=keep)
        self.running = True
        cocotb.start_soon(self._run())

    async def _run(self):
        env = self.env
        model = env.model
        while self.running:
            await env.edge
            cycle = env.cycle()
            uncharged = model.uncharged(cycle)
            shared = model.accounts.shared_use(model.settings.reservation, cycle)
            sending = model.sending_cells()
            accounts = model.accounts
            reservation = model.settings.reservation
            shared_least = max(shared.low, allocated_outside(env, reservation, cycle))
            parts = (env.allocated_pages(), accounts.pages_low, accounts.pages_high,
                     sum(max(0, low - reserved) for low, reserved in zip(accounts.queue_low, reservation)),
                     sum(min(high, reserved) for high, reserved in zip(accounts.queue_high, reservation)))
            self.samples.append(Sample(cycle, env.free_count(), uncharged.low, uncharged.high, shared_least,
                                       shared.high + sending, model.reserved_unused(), accounts.unpaid(cycle),
                                       parts))

    def over(self, first, last):
        return [sample for sample in self.samples if first <= sample.cycle <= last]


@dataclass
class Reading:
    name: str
    value: int
    start: int
    end: int
    low: float
    high: float
    free: int
    unused: int
    unpaid: int
    lowest: Sample
    gap: int

    @property
    def deficit(self):
        return max(0, self.low - self.value)

    def describe(self):
        return (f"{self.name} {self.value} read over cycles {self.start} to {self.end}, model {self.low:.0f} to "
                f"{self.high:.0f} ({self.unpaid} pages unpaid within the last {self.gap} cycles)")


async def read_account(env, trace, name):
    """Read UNCHARGED_PAGES or SHARED_USE and return it with the model's band over the cycles it can show."""
    start = env.cycle()
    value = await register(env, name) & 0xFFFF
    end = env.cycle()
    samples = trace.over(start - SHARED_USE_DELAY, end)
    if not samples:
        env.fail(f"no model sample over cycles {start} to {end}")
    if name == "UNCHARGED_PAGES":
        lowest = min(samples, key=lambda sample: sample.uncharged_low)
        low = lowest.uncharged_low
        high = max(sample.uncharged_high for sample in samples)
    else:
        lowest = min(samples, key=lambda sample: sample.shared_low)
        low = lowest.shared_low
        high = max(sample.shared_high for sample in samples)
    return Reading(name, value, start, end, low, high, max(sample.free for sample in samples),
                   min(sample.unused for sample in samples), min(sample.unpaid for sample in samples), lowest,
                   env.geometry.released_gap)


def check_reading(env, reading, label):
    """Compare a reading with its band, and the third invariant in the form that needs the design's count."""
    if not reading.low <= reading.value <= reading.high:
        env.defer(f"{label}: {reading.describe()}")
        env.log.info("%s: lowest model sample of the read at %s", label, reading.lowest.describe())
        return False
    if reading.name == "UNCHARGED_PAGES" and reading.free + reading.value < reading.unused:
        env.defer(f"{label}: free pages at most {reading.free} plus UNCHARGED_PAGES {reading.value} below the "
                  f"{reading.unused} reserved pages not yet used, read over cycles {reading.start} to {reading.end}")
        return False
    return True


def multicast_frames(env, pairs, per_pair, cells):
    """Queue frames of a best-effort class on pairs of ports, each pair's frames from an ingress port of its own."""
    specs = []
    ports = env.geometry.num_ports
    for number in range(per_pair):
        for first, second in pairs:
            spec = env.forwarding.frame((second + 1) % ports, 1 << first | 1 << second, cells * CELL_BYTES - 5,
                                        class_id=MULTICAST_CLASS)
            specs.append(spec)
            env.send(spec)
    return specs


def queued_frames(env, queues):
    return {id(copy.frame): copy.frame for queue in queues for copies in env.model.queues[queue].values()
            for copy in copies}


def frames_released(env, frames):
    """Cycle and pages of each of the given frames whose every copy has left."""
    by_frame = {}
    for delivery in env.model.deliveries:
        if id(delivery.copy.frame) in frames:
            by_frame.setdefault(id(delivery.copy.frame), []).append(delivery.last_cycle)
    return sorted((max(ends), cells_of(len(frames[key].data))) for key, ends in by_frame.items()
                  if len(ends) == len(frames[key].copies))


class Offered:
    """Best effort offered to held queues, and scheduled frames within their reservation, from every port."""

    def __init__(self, env, queues, reserved_port):
        self.env = env
        self.queues = queues
        self.reserved_port = reserved_port
        self.running = False
        self.scheduled = []
        self.offered = 0

    def start(self):
        self.running = True
        cocotb.start_soon(self._best_effort())
        cocotb.start_soon(self._scheduled())

    def stop(self):
        self.running = False

    async def _best_effort(self):
        env = self.env
        ports = env.geometry.num_ports
        while self.running:
            for src in range(ports):
                if env.sources[src].count() < 2:
                    port, class_id = divmod(self.queues[self.offered % len(self.queues)], NUM_CLASSES)
                    env.send(env.forwarding.unicast(src, port, FILL_CELLS * CELL_BYTES - 3, class_id=class_id))
                    self.offered += 1
            await env.cycles(OFFER_SPACING)

    async def _scheduled(self):
        env = self.env
        ports = env.geometry.num_ports
        number = 0
        while self.running:
            spec = env.forwarding.unicast(number % ports, self.reserved_port, SCHEDULED_CELLS * CELL_BYTES - 1,
                                          class_id=SCHEDULED)
            self.scheduled.append(spec)
            env.send(spec)
            number += 1
            await env.cycles(SCHEDULED_SPACING)


async def queue_unicast(env, queue, frames, cells, what):
    """Queue unicast frames on a held queue from every ingress port and wait until they are in."""
    ports = env.geometry.num_ports
    port, class_id = divmod(queue, NUM_CLASSES)
    for number in range(frames):
        env.send(env.forwarding.unicast(number % ports, port, cells * CELL_BYTES - 3, class_id=class_id))
    await env.wait_for(env.sources_idle, 40 * cells * frames + 20_000, f"{what} sent")
    await env.cycles(300)
    env.log.info("%s: %d frames of %d cells on queue %d", what, frames, cells, queue)


async def fill_shared_pool(env, queues, shared_size, share=1.25):
    """Best effort with alpha 8 onto held queues, more than the pool, so that the thresholds refuse the rest."""
    ports = env.geometry.num_ports
    frames = int(shared_size * share) // FILL_CELLS
    env.log.info("fill the shared pool of %d pages: %d frames of %d cells to queues %s", shared_size, frames,
                 FILL_CELLS, queues)
    for number in range(frames):
        port, class_id = divmod(queues[number % len(queues)], NUM_CLASSES)
        env.send(env.forwarding.unicast(number % ports, port, FILL_CELLS * CELL_BYTES - 3, class_id=class_id))
    await env.wait_for(env.sources_idle, 60 * frames + 20_000, "fill frames sent")
    await env.cycles(300)
    shared = await register(env, "SHARED_USE") & 0xFFFF
    env.log.info("shared pool filled: SHARED_USE %d of %d, free_count %d", shared, shared_size, env.free_count())


class Flusher:
    """Runs one queue flush at a time from the reading loop, so that no two register accesses overlap."""

    def __init__(self, env, queues):
        self.env = env
        self.waiting = list(queues)
        self.running = None
        self.written = 0
        self.done = []

    @property
    def finished(self):
        return not self.waiting and self.running is None

    async def step(self):
        env = self.env
        if self.running is None:
            if self.waiting:
                self.running = self.waiting.pop(0)
                _, self.written = await write_flush(env, self.running)
            return
        if env.cycle() < self.written + FLUSH_EFFECT_CYCLES + 8:
            return
        status = await flush_status(env)
        if status["busy"]:
            return
        if status["queue"] != self.running:
            env.fail(f"FLUSH_STATUS shows queue {status['queue']} after the flush of queue {self.running}")
        env.model.flush_done(self.running, status["removed"], env.cycle())
        env.log.info("flush of queue %d done by cycle %d, %d copies removed, written at cycle %d", self.running,
                     env.cycle(), status["removed"], self.written)
        self.done.append((self.running, self.written, env.cycle(), status["removed"]))
        self.running = None


async def set_up(env):
    """Slowest reclaim share, a reservation for the scheduled class on one port and the rest in the shared pool."""
    geometry = env.geometry
    await env.setting("SCRUB_INTERVAL", 0)
    await env.setting("RECLAIM_SHARE", SLOWEST_RECLAIM)
    reserved_queue = queue_of(RESERVED_PORT, SCHEDULED)
    shared_size = geometry.num_pages - 512 - RESERVED
    profiles = dict(EAGER)
    profiles[SCHEDULED] = ClassProfile(scheduled=True, overflow=False)
    await apply_settings(env, settings_with(env, reservations={reserved_queue: RESERVED}, shared_size=shared_size,
                                            profiles=profiles))
    env.scheduler.enabled = True
    return reserved_queue, shared_size


async def back_to_zero(env, label, limit=300_000):
    """Release every queue, drain, and read every account and the page total back at zero."""
    hold_queues(env, [])
    hold_ports(env, [])
    await env.drain(limit=limit)
    await check_idle_accounts(env)
    free = await register(env, "FREE_PAGES")
    if free != env.geometry.num_pages:
        env.fail(f"{label}: FREE_PAGES {free} once idle")
    if not env.model.reservations_set():
        env.fail(f"{label}: no reservation set, so the third invariant was not checked")
    env.log.info("%s: every account zero, %d pages free; least margin of the third invariant %d pages", label, free,
                 env.reserve_margin)


def scheduled_losses(env, queue, specs):
    """Scheduled copies within the reservation that were refused or never left whole."""
    streams = {spec.stream for spec in specs}
    refused = [copy for copy in env.model.refused if copy.queue == queue]
    sent = [d for d in env.model.deliveries if d.copy.queue == queue and not d.abort
            and d.copy.frame.user.stream in streams]
    return refused, len(specs) - len(sent)


@cocotb.test()
async def released_under_reclaim_backlog(dut):
    """Multicast frames released whole on three port pairs while flushes of long frames keep reclaim busy, with the
    shared pool full and best effort and scheduled frames arriving.

    Reads of UNCHARGED_PAGES and SHARED_USE alternate and are compared with the model over their access. While a
    flush runs, the model does not know which flushed copies are already removed, so the low bound of
    UNCHARGED_PAGES leaves the flushed pages out and is weak. The low bound of SHARED_USE counts every allocated page
    outside the reservations and the further copies of multicast frames, and it is the check that sees a release
    held back from U. It leaves out the pages of frames that only the copies of a running flush pay for, because a
    removed copy's pages may be out of both Q and U for up to the released-frame bound after the removal, whose cycle
    the model does not know.
    """
    env = ErrorsEnv(dut, watchdog=3_000_000)
    await env.start()
    geometry = env.geometry
    ports = geometry.num_ports
    reclaim_source = ports
    reserved_queue, shared_size = await set_up(env)
    hold_ports(env, range(ports))

    # Multicast frames on port pairs, long unicast frames for flushes that keep reclaim busy, then best effort in the
    # rest of the shared pool
    pairs = [(port, port + 1) for port in range(0, ports - 1, 2)]
    specs = multicast_frames(env, pairs, MULTICAST_FRAMES, MULTICAST_CELLS)
    env.log.info("queueing %d multicast frames of %d cells on port pairs %s", len(specs), MULTICAST_CELLS, pairs)
    await env.wait_for(env.sources_idle, 200_000, "multicast frames queued")
    await env.cycles(400)
    frames = queued_frames(env, [queue_of(port, MULTICAST_CLASS) for port in range(ports)])
    flushed = [queue_of(port, FLUSH_CLASS) for port in range(ports)]
    for queue in flushed:
        await queue_unicast(env, queue, FLUSH_FRAMES, FLUSH_CELLS, "frames to flush")
    fill_queues = [queue_of(port, class_id) for port in range(ports) for class_id in FILL_CLASSES]
    hold_queues(env, fill_queues + flushed)
    await fill_shared_pool(env, fill_queues, shared_size)

    # Every walker sends the multicast frames side by side, flushes start once the first ones are being sent and
    # keep reclaim busy as they end, and best effort and scheduled frames keep arriving
    trace = AccountTrace(env)
    offered = Offered(env, fill_queues, RESERVED_PORT)
    offered.start()
    flusher = Flusher(env, flushed)
    frees_before = len(env.pages.free_log)
    hold_ports(env, [])
    start = env.cycle()
    env.log.info("multicast released at cycle %d, flushes of queues %s one after another from %d cycles later",
                 start, flushed, FLUSH_DELAY)

    readings = []
    multicast = [queue_of(port, MULTICAST_CLASS) for port in range(ports)]
    sent_at = None
    for number in range(READ_LIMIT):
        for name in ("UNCHARGED_PAGES", "SHARED_USE"):
            reading = await read_account(env, trace, name)
            readings.append(reading)
            check_reading(env, reading, f"read {number} during the release")
        if env.cycle() >= start + FLUSH_DELAY:
            await flusher.step()

        # Pages of multicast frames released more than the bound ago, and reclaim's frees of every kind since
        cycle = env.cycle()
        released = sum(pages for when, pages in frames_released(env, frames)
                       if when < cycle - env.geometry.released_gap)
        reclaimed = sum(1 for _, source, _ in env.pages.free_log[frees_before:] if source == reclaim_source)
        if number % 8 == 0:
            env.log.info("cycle %d: %s; %s; %d multicast pages released over %d cycles ago, %d reclaim frees since "
                         "the release", cycle, readings[-2].describe(), readings[-1].describe(), released,
                         env.geometry.released_gap, reclaimed)
        if sent_at is None and all(not any(env.model.queues[queue].values()) for queue in multicast):
            sent_at = cycle
        if sent_at is not None and flusher.finished and cycle > sent_at + RECLAIM_WAIT:
            break
    offered.stop()
    trace.running = False
    end = env.cycle()

    # Summary of the readings
    below = [reading for reading in readings if reading.value < reading.low]
    above = [reading for reading in readings if reading.value > reading.high]
    worst = max(readings, key=lambda reading: reading.deficit)
    walker_frees = sum(1 for _, source, _ in env.pages.free_log[frees_before:] if source != reclaim_source)
    env.log.info("%d readings from cycle %d to %d: %d below the model, %d above; largest shortfall %d pages (%s)",
                 len(readings), start, end, len(below), len(above), worst.deficit, worst.describe())
    env.log.info("%d best-effort frames offered and %d scheduled frames sent during the release, %d walker frees, "
                 "flushes %s", offered.offered, len(offered.scheduled), walker_frees, flusher.done)
    if not flusher.finished:
        env.fail(f"flushes still running after {READ_LIMIT} rounds of reads")

    await back_to_zero(env, "release under a reclaim backlog")
    refused, lost = scheduled_losses(env, reserved_queue, offered.scheduled)
    if refused or lost:
        env.fail(f"{len(refused)} scheduled copies refused and {lost} not sent whole, all within the reservation")
    env.finish()


async def timed_read(env, trace, frame_end, label):
    """Read UNCHARGED_PAGES and SHARED_USE from the first cycle at which the oldest value either can show is past
    the bound after the frame's last copy ended."""
    due = frame_end + env.geometry.released_gap + SHARED_USE_DELAY + 1
    await env.cycles(due - env.cycle())
    results = []
    for name in ("UNCHARGED_PAGES", "SHARED_USE"):
        reading = await read_account(env, trace, name)
        env.log.info("%s: %s, access started %d cycles after the last copy ended", label, reading.describe(),
                     reading.start - frame_end)
        check_reading(env, reading, label)
        results.append(reading)
    return results


async def release_bound(env, flushed_frames):
    """Release one multicast frame on a port pair, optionally while a flush of long frames keeps reclaim's input
    full, and read the accounts just past the bound after its later copy ends."""
    geometry = env.geometry
    ports = geometry.num_ports
    await set_up(env)
    hold_ports(env, range(ports))
    first, second = 0, 1
    tagged = env.forwarding.frame(2, 1 << first | 1 << second, TAGGED_CELLS * CELL_BYTES - 5,
                                  class_id=MULTICAST_CLASS)
    env.send(tagged)
    flushed = queue_of(FLUSH_PORT, FLUSH_CLASS)
    if flushed_frames:
        await queue_unicast(env, flushed, flushed_frames, FLUSH_CELLS, "frames to flush")
    await env.wait_for(env.sources_idle, 200_000, "frames queued")
    await env.cycles(400)
    frames = queued_frames(env, [queue_of(first, MULTICAST_CLASS)])

    # Follow the copies of the tagged frame
    ended = []
    env.tx_listeners.append(lambda delivery: id(delivery.copy.frame) in frames and ended.append(delivery.last_cycle))
    trace = AccountTrace(env)
    hold_queues(env, [flushed])
    if flushed_frames:
        await write_flush(env, flushed)
        await env.cycles(FLUSH_EFFECT_CYCLES + FLUSH_START_WAIT)
    hold_ports(env, [])
    reclaim_before = sum(1 for _, source, _ in env.pages.free_log if source == ports)
    await env.wait_for(lambda: len(ended) == 2, 200_000, "tagged frame sent on both ports", step=1)
    frame_end = max(ended)
    reclaimed = sum(1 for cycle, source, _ in env.pages.free_log if source == ports and cycle <= frame_end)
    env.log.info("tagged frame of %d cells: later copy ended at cycle %d, %d reclaim frees from the release to then",
                 TAGGED_CELLS, frame_end, reclaimed - reclaim_before)
    label = "tagged frame" + (f" during a flush of {flushed_frames} frames" if flushed_frames else " on an idle block")
    await timed_read(env, trace, frame_end, label)
    trace.running = False
    if flushed_frames:
        status = await flush_status(env)
        env.log.info("%s: FLUSH_STATUS after the reads %s", label, status)
        if not status["busy"]:
            env.defer(f"{label}: the flush was done before the reads, so reclaim may have had no backlog")
        await wait_flush(env, flushed, limit=100_000)
    await back_to_zero(env, label)
    env.finish()


@cocotb.test()
async def release_bound_single(dut):
    """One multicast frame on an idle block: UNCHARGED_PAGES and SHARED_USE read just past the bound after its later
    copy ends.

    The ports do not show the bound at cycle precision. A register read takes about 20 core cycles and shows the
    account of some cycle within it, and U in the compare may be up to 8 cycles old, so a read is started 9 cycles
    past the released-frame bound after the last beat of the later copy (37 cycles in the large build, 28 in the
    small) and compared with the model over its whole access. A count that comes up to about 57 cycles (48 in the
    small build) after the last beat can pass.
    """
    env = ErrorsEnv(dut, watchdog=1_000_000)
    await env.start()
    await release_bound(env, 0)


@cocotb.test()
async def release_bound_during_flush(dut):
    """The read of the single case, with the frame's later copy ending while a flush of long frames keeps reclaim
    busy, so that more than eight releases can wait for it. The same precision applies."""
    env = ErrorsEnv(dut, watchdog=1_000_000)
    await env.start()
    await release_bound(env, BOUND_FLUSH_FRAMES)


@pytest.mark.parametrize("which", ["small"])
def test_top_released_under_reclaim_backlog(which):
    run_top(which, __file__, "released_under_reclaim_backlog")


@pytest.mark.parametrize("which", ["small"])
def test_top_release_bound_single(which):
    run_top(which, __file__, "release_bound_single")


@pytest.mark.parametrize("which", ["small"])
def test_top_release_bound_during_flush(which):
    run_top(which, __file__, "release_bound_during_flush")
