# Enqueue and export latency

import sys
from bisect import bisect_right
from collections import Counter, deque
from dataclasses import dataclass, field
from pathlib import Path

import cocotb
import pytest

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

from model import Verdict, queue_of  # noqa: E402
from model.geometry import CELL_BYTES  # noqa: E402
from tb.bench import run_top  # noqa: E402
from tb.env import TopEnv  # noqa: E402
from tb.flush import hold_queues  # noqa: E402
from tb.power import commit_settings  # noqa: E402

LENGTH_W = 14
MEASURED_CLASSES = (6, 7)
BACKGROUND_CLASSES = range(6)
SLOW_INGRESS = 0.3
BUSY_INGRESS = 0.35
BUSY_EGRESS = 0.9
LIGHT_SLEEP_IDLE = 4
SEPARATING_LENGTH = 8 * 64

# Edges to wait for a rise or a refresh before the copy counts as missing
GIVE_UP = 2_000

# Bare bounds of the specification, in edges from the reference edge
STORED_ONE_CELL = 11
STORED_CELLS = 13
CUT_FIRST_CELL = 11
CUT_END = 11
CUT_END_AFTER_LAST_PLACED = 3
OTHER_WRITER_END = 3
DEFAULT_LIGHT_SLEEP_IDLE = 0x40
LINK_CHAIN_WRITE = 0

# Link accesses counted as waits of a chain write: walker and reclaim reads, free-list pushes and null writes.
# The bounds do not name list pops or the scrubber
LINK_WAIT_KINDS = (1, 2, 3, 5)

# Edges before the reference edge from which an event can still fall after it. They are wider than the
# design needs, so the check errs toward the design.
ENQUEUE_REACH = 40
WRITER_END_REACH = 16
GRANT_REACH = 6
PREVIOUS_CUT_REACH = 48

KINDS = {
    "stored": "store-and-forward last beat to o_q_nonempty",
    "cut_first": "cut-through first cell to o_q_nonempty",
    "cut_end": "cut-through last beat to the refreshed export",
}


@dataclass
class Timing:
    kind: str
    copy: object
    queue: int
    start: int
    copies: int
    rank: int
    phase: str
    enqueues_before: int = 0
    seen: int | None = None
    note: str = ""
    previous_cut_end: int | None = None
    bound: int | None = None
    terms: dict = field(default_factory=dict)
    exception: str = ""

    @property
    def latency(self):
        return None if self.seen is None else self.seen - self.start


@dataclass
class QueueState:
    waiting: deque = field(default_factory=deque)
    open: list = field(default_factory=list)
    writer: object = None


class LatencyWatch:
    """Times the copies that reach the head of an empty queue, from the ingress beat that queues them to the
    edge at which their queue shows them, and cut-through copies from their writer's last beat to the export of
    the final length.

    A time is the number of edges from the edge that takes the beat to the first edge at which a grant would see
    the new export, so both ends are sampled alike. A queue holding a cut-through copy whose export is not yet
    final is kept out of the scheduler's requests, so the copy is still at the head when its writer ends.
    """

    def __init__(self, env, measured_queues):
        self.env = env
        self.dut = env.dut
        self.measured = set(measured_queues)
        self.queues = [QueueState() for _ in range(env.geometry.num_queues)]
        self.timings = []
        self.skipped = Counter()
        self.held = set()
        self.phase = "plain"
        self.enqueue_cycles = deque()
        self.running = True
        self.light_sleep_idle = DEFAULT_LIGHT_SLEEP_IDLE

        # Edges of the events that the stated bounds add to
        self.allocations = []
        self.stalls = []
        self.link_waits = []
        self.grants = []
        self.writer_ends = []
        self.enqueues = []
        self.last_cut_end = {}
        self.first_cells = {}
        hold_queues(env, [])
        env.model.enqueue_listeners.append(self._enqueued)
        env.model.frame_listeners.append(self._frame_end)
        env.scheduler.listeners.append(self._granted)
        cocotb.start_soon(self._sample())

    def busy(self, queue):
        return bool(self.queues[queue].waiting)

    def _enqueued(self, copy):
        frame = copy.frame
        cycle = self.env.model.now
        self.enqueue_cycles.append(cycle)
        queue = copy.queue
        state = self.queues[queue]
        empty = not state.waiting
        state.waiting.append(copy)
        self.enqueues.append((cycle, frame.number))
        if frame.cut_through:
            self.first_cells.setdefault(frame.number, cycle)
        if queue not in self.measured:
            return
        if not empty:
            self.skipped["behind another copy"] += 1
            return
        if copy.verdict is not Verdict.ADMIT:
            self.skipped["open admission"] += 1
            return

        # Note the other copies queued in the last cycles, the frame's own earlier copies included
        recent = sum(1 for value in self.enqueue_cycles if cycle - 16 <= value <= cycle) - 1
        kind = "cut_first" if frame.cut_through else "stored"
        state.open.append(Timing(kind, copy, queue, cycle, 0, 0, self.phase, recent,
                                 previous_cut_end=self.last_cut_end.get(frame.src)))
        if frame.cut_through:
            state.writer = copy
            self.held.add(queue)
            self._hold()

    def _frame_end(self, frame):
        if not frame.cut_through:
            return
        cycle = self.env.model.now
        self.writer_ends.append((cycle, frame.src, frame))
        self.last_cut_end[frame.src] = cycle
        for copy in frame.copies:
            queue = copy.queue
            state = self.queues[queue]
            if queue not in self.measured or state.writer is not copy:
                continue
            state.writer = None
            if not state.waiting or state.waiting[0] is not copy:
                self._release(queue)
                continue
            if copy.verdict is not Verdict.ADMIT or copy.open_cell is not None:
                self.skipped["open admission at the writer end"] += 1
                self._release(queue)
                continue
            state.open.append(Timing("cut_end", copy, queue, cycle, 0, 0, self.phase))

    def _granted(self, grant):
        self.grants.append(grant.cycle)
        queue = queue_of(grant.port, grant.class_id)
        state = self.queues[queue]
        if state.waiting:
            state.waiting.popleft()
        for timing in state.open:
            if timing.seen is None and timing.start <= grant.cycle:
                timing.note = f"granted at cycle {grant.cycle} before it was seen"
                self.env.log.error("latency: queue %d, %s copy of stream 0x%03x %s", queue, timing.kind,
                                   timing.copy.frame.user.stream, timing.note)
        state.open = [timing for timing in state.open if timing.seen is None and timing.start > grant.cycle]

    def _hold(self):
        hold_queues(self.env, self.held)

    async def _sample(self):
        dut = self.dut
        top = self.env.top
        mask = (1 << LENGTH_W) - 1
        banks = self.env.geometry.num_banks
        last_access = [0] * banks
        while self.running:
            await self.env.edge
            cycle = self.env.cycle()
            while self.enqueue_cycles and self.enqueue_cycles[0] < cycle - 16:
                self.enqueue_cycles.popleft()

            # Record allocations, write stalls and the link accesses that can hold up a chain write
            if not self.env.ports_open(cycle):
                continue
            if int(top.alloc_valid.value):
                self.allocations.append(cycle)
            if int(top.alloc_stall.value):
                self.stalls.append(cycle)
            valid = int(top.link_access_valid.value)
            if valid:
                kinds = int(top.link_access_kind.value)
                wait = False
                for bank in range(banks):
                    if valid >> bank & 1:
                        kind = kinds >> (3 * bank) & 7
                        idle = cycle - last_access[bank]
                        if kind in LINK_WAIT_KINDS or (kind == LINK_CHAIN_WRITE and self.light_sleep_idle
                                                       and idle > self.light_sleep_idle):
                            wait = True
                        last_access[bank] = cycle
                if wait:
                    self.link_waits.append(cycle)

            pending = [state for state in self.queues if state.open]
            if not pending:
                continue
            nonempty = dut.o_q_nonempty.value
            if not nonempty.is_resolvable:
                continue
            nonempty = int(nonempty)
            lengths = None
            bounds = None
            for state in pending:
                for timing in list(state.open):
                    # The edge that takes the beat still shows the export from before it
                    if timing.start >= cycle:
                        continue
                    queue = timing.queue
                    shown = nonempty >> queue & 1
                    if timing.kind == "cut_end" and shown:
                        if lengths is None:
                            lengths = int(dut.o_q_head_length.value)
                            bounds = int(dut.o_q_head_bound.value)
                        final = len(timing.copy.expected) if timing.copy.expected is not None else None
                        shown = not (bounds >> queue & 1) and (lengths >> (LENGTH_W * queue) & mask) == final
                    if shown:
                        timing.seen = cycle
                        self.timings.append(timing)
                        state.open.remove(timing)
                        self._release(queue)
                    elif cycle - timing.start > GIVE_UP:
                        timing.note = f"not seen within {GIVE_UP} edges"
                        self.timings.append(timing)
                        state.open.remove(timing)
                        self._release(queue)
                        self.env.log.error("latency: queue %d, %s copy of stream 0x%03x %s", queue, timing.kind,
                                           timing.copy.frame.user.stream, timing.note)

    def _release(self, queue):
        state = self.queues[queue]
        if queue in self.held and not state.open and state.writer is None:
            self.held.discard(queue)
            self._hold()

    @staticmethod
    def _count(cycles, low, high):
        """Events at edges after low up to and including high."""
        return bisect_right(cycles, high) - bisect_right(cycles, low)

    def _writer_end_edges(self, low, high, exclude_src=None):
        """Edges that the writer ends after low up to high can take: one for the end and one for each final length
        written to a queued copy, and for another port's end up to 3 edges and its wait for its own last copy."""
        total = 0
        for cycle, src, frame in self.writer_ends:
            if not low < cycle <= high or src == exclude_src:
                continue
            copies = len(frame.copies)
            if exclude_src is None:
                total += 1 + copies
            else:
                placed = self.first_cells.get(frame.number, cycle) + CUT_FIRST_CELL + copies
                total += OTHER_WRITER_END + max(0, placed - cycle)
        return total

    def bound_all(self):
        """Give each timing its bound from the stated sentences, or the reason it is left out of the check.

        Terms that the ports do not show are counted from what they do show, and always on the high side: every
        allocation after the counted edge for the cells decided after it, every link access of a named kind for
        the waits of chain writes, every copy queued by another frame from a few cycles before the counted edge
        for the copies placed ahead, and every writer end, final length and grant near it for the cycles in which
        placement waits.
        """
        shown = {}
        for timing in self.timings:
            if timing.kind != "cut_end" and timing.seen is not None:
                shown.setdefault(timing.copy.frame.number, {})[timing.copy.port] = timing.seen
        for timing in self.timings:
            if timing.seen is None:
                continue
            frame = timing.copy.frame
            start, seen = timing.start, timing.seen

            # First three waits of the enqueue time, which the export bound takes as well
            terms = {
                "cells decided": max(0, self._count(self.allocations, start, seen) - 1),
                "stalls": self._count(self.stalls, start, seen),
                "link": self._count(self.link_waits, start, seen),
            }
            if timing.kind == "cut_end":
                placed = shown.get(frame.number, {})
                if len(placed) != len(frame.copies):
                    timing.exception = "a copy of the frame was placed on a queue that was not empty"
                    continue
                if any(copy.refused_cell is not None or copy.flushed or copy.abort for copy in frame.copies):
                    timing.exception = "a copy of the frame was cut"
                    continue
                terms["other writer ends"] = self._writer_end_edges(start - WRITER_END_REACH, seen,
                                                                    exclude_src=frame.src)
                base = max(start + CUT_END, max(placed.values()) - 1 + CUT_END_AFTER_LAST_PLACED) - start
            else:
                # The wait for the previous cut-through frame of a port cannot be seen, so stimulus keeps such
                # frames apart and a frame that still follows one closely is left out
                previous = timing.previous_cut_end
                if frame.cut_through and previous is not None and previous >= start - PREVIOUS_CUT_REACH:
                    timing.exception = "the previous cut-through frame of the port ended shortly before"
                    continue
                if frame.cut_through:
                    base = CUT_FIRST_CELL
                else:
                    base = STORED_ONE_CELL if len(frame.data) <= CELL_BYTES else STORED_CELLS
                terms["lower copies"] = sum(1 for copy in frame.copies if copy.port < timing.copy.port)
                others = [cycle for cycle, number in self.enqueues if number != frame.number]
                terms["other copies"] = self._count(others, start - ENQUEUE_REACH, seen)
                terms["writer ends and grants"] = (self._writer_end_edges(start - WRITER_END_REACH, seen)
                                                   + self._count(self.grants, start - GRANT_REACH, seen))
            timing.terms = terms
            timing.bound = base + sum(terms.values())

    def check_bounds(self):
        """Log the bare and the full bounds met and return the timings over their bound."""
        self.bound_all()
        over = []
        for kind, meaning in KINDS.items():
            for phase in ("plain", "mixed"):
                checked = [timing for timing in self.timings
                           if timing.kind == kind and timing.phase == phase and timing.bound is not None]
                excepted = Counter(timing.exception for timing in self.timings
                                   if timing.kind == kind and timing.phase == phase and timing.exception)
                bare = [timing for timing in checked
                        if not any(value for name, value in timing.terms.items() if name != "lower copies")]
                late = [timing for timing in checked if timing.latency > timing.bound]
                over += late
                slack = min((timing.bound - timing.latency for timing in checked), default=None)
                added = Counter(name for timing in checked for name, value in timing.terms.items() if value)
                self.env.log.info("bounds, %s frames: %s, %d copies checked, %d of them with no added edge, %d over "
                                  "their bound, least slack %s, left out %s, copies with each added term %s", phase,
                                  meaning, len(checked), len(bare), len(late), slack, dict(excepted), dict(added))
                for timing in late:
                    self.env.log.error("bounds: %s, queue %d, stream 0x%03x from cycle %d took %d edges, bound %d "
                                       "(%s)", meaning, timing.queue, timing.copy.frame.user.stream, timing.start,
                                       timing.latency, timing.bound, timing.terms)
        return over

    def report(self, label):
        """Log the distribution of each kind by phase, and return the timings."""
        for timing in self.timings:
            together = sorted(item.port for item in timing.copy.frame.copies
                              if item.enqueued == timing.copy.enqueued)
            timing.copies = len(together)
            timing.rank = together.index(timing.copy.port) if timing.copy.port in together else 0
        for phase in sorted({timing.phase for timing in self.timings}):
            for kind, meaning in KINDS.items():
                values = [timing.latency for timing in self.timings
                          if timing.phase == phase and timing.kind == kind and timing.latency is not None]
                if not values:
                    continue
                histogram = ", ".join(f"{value}: {count}" for value, count in sorted(Counter(values).items()))
                self.env.log.info("%s frames: %s, %d copies, %d to %d edges (%s)", phase, meaning, len(values),
                                  min(values), max(values), histogram)
            for kind in ("stored", "cut_first"):
                by_rank = {}
                for timing in self.timings:
                    if timing.phase == phase and timing.kind == kind and timing.latency is not None:
                        by_rank.setdefault(timing.rank, []).append(timing.latency)
                if len(by_rank) > 1:
                    shown = ", ".join(f"copy {rank}: {min(values)} to {max(values)}"
                                      for rank, values in sorted(by_rank.items()))
                    self.env.log.info("%s frames: %s by the copy's place in its frame (%s)", phase, KINDS[kind], shown)
            # Show the slowest copies of each kind with what else was queued around them
            for kind in KINDS:
                slowest = sorted((timing for timing in self.timings if timing.phase == phase and timing.kind == kind
                                  and timing.latency is not None), key=lambda timing: -timing.latency)[:3]
                for timing in slowest:
                    self.env.log.info("%s frames, %s: %d edges from cycle %d, queue %d, stream 0x%03x, copy %d of "
                                      "%d, %d other copies queued in the 16 cycles before", phase, kind,
                                      timing.latency, timing.start, timing.queue, timing.copy.frame.user.stream,
                                      timing.rank + 1, timing.copies, timing.enqueues_before)
        missing = [timing for timing in self.timings if timing.latency is None]
        self.env.log.info("%s: %d timings, %d not seen, copies left out %s", label, len(self.timings), len(missing),
                          dict(self.skipped))
        return self.timings


def measured_queues(env):
    return [queue_of(port, class_id) for port in range(env.geometry.num_ports) for class_id in MEASURED_CLASSES]


async def send_and_wait(env, watch, spec, label):
    """Send one measured frame to empty queues and wait until every copy has left."""
    destinations = [port for port in range(env.geometry.num_ports) if spec.port_map >> port & 1]
    queues = [queue_of(port, spec.class_id) for port in destinations]
    if any(watch.busy(queue) for queue in queues):
        env.fail(f"{label}: a destination queue still holds a copy")
    delivered = env.model.stats.get("delivered", 0)
    env.send(spec)
    await env.wait_for(lambda: env.model.stats.get("delivered", 0) >= delivered + len(destinations), 60_000,
                       f"{label}: copies sent", step=8)
    env.log.info("%s: %d copies sent by cycle %d", label, len(destinations), env.cycle())


async def plain_frames(env, watch):
    """One measured frame at a time, unicast and multicast, stored and cut-through, on an otherwise idle block with
    light sleep off."""
    forwarding = env.forwarding
    ports = env.geometry.num_ports
    rng = env.rng

    # Keep every bank out of light sleep and the cells of a frame from piling up in its cell FIFO, so that the bare
    # bounds apply
    await commit_settings(env, LIGHT_SLEEP_IDLE=0)
    watch.light_sleep_idle = 0
    env.set_ingress_gaps(SLOW_INGRESS)
    env.scheduler.enabled = True
    every = (1 << ports) - 1
    maps = [1 << 1, 1 << 0 | 1 << 3, 1 << 2 | 1 << 4 | 1 << (ports - 1), every]
    number = 0
    for cut_through in (False, True):
        lengths = (65, 129, 700, 1500, 3000) if cut_through else (1, 64, 65, 700, 1500)
        for port_map in maps:
            for length in lengths:
                src = number % ports
                class_id = MEASURED_CLASSES[number % len(MEASURED_CLASSES)]
                number += 1
                spec = forwarding.frame(src, port_map, length, class_id=class_id, cut_through=cut_through)
                label = (f"frame {number}: {length} bytes {'cut-through' if cut_through else 'stored'} from port "
                         f"{src} to ports 0x{port_map:x}, class {class_id}")
                await send_and_wait(env, watch, spec, label)
        await env.cycles(rng.randint(50, 150))
    env.set_ingress_gaps(1.0)
    await env.drain(limit=60_000)


async def background(env, state):
    """Keep every ingress port busy with frames to the classes that are not measured.

    A cut-through frame is followed on its port by a stored frame of at least 8 cells, so that no cut-through frame
    waits for the writer end of the one before it.
    """
    forwarding = env.forwarding
    rng = env.rng
    ports = env.geometry.num_ports
    while state["running"]:
        for port in range(ports):
            if env.sources[port].count() < 2:
                after_cut = state["last_cut"][port]
                cut_through = not after_cut and rng.random() < 0.5
                length = rng.randint(SEPARATING_LENGTH, 1500) if after_cut else rng.randint(64, 1500)
                env.send(forwarding.frame(port, forwarding.random_map(0.15), length,
                                          class_id=rng.choice(BACKGROUND_CLASSES), cut_through=cut_through))
                state["last_cut"][port] = cut_through
                state["sent"] += 1
        await env.cycles(16)


async def mixed_frames(env, watch, frames):
    """Measured frames among background traffic on every port, with light sleep after a few idle cycles."""
    forwarding = env.forwarding
    ports = env.geometry.num_ports
    rng = env.rng
    await commit_settings(env, LIGHT_SLEEP_IDLE=LIGHT_SLEEP_IDLE)
    watch.light_sleep_idle = LIGHT_SLEEP_IDLE
    watch.phase = "mixed"
    env.scheduler.enabled = True
    env.set_ingress_gaps(BUSY_INGRESS)
    env.set_backpressure(BUSY_EGRESS)
    state = {"running": True, "sent": 0, "last_cut": [False] * ports}
    cocotb.start_soon(background(env, state))

    # A measured queue stays claimed from the send until its copy has left or was refused
    claimed = {}

    def left(delivery):
        copy = delivery.copy
        if claimed.get(copy.queue) == copy.frame.user.stream:
            del claimed[copy.queue]

    env.tx_listeners.append(left)
    sent = 0
    while sent < frames:
        await env.cycles(rng.randint(20, 120))
        for copy in env.model.refused:
            if claimed.get(copy.queue) == copy.frame.user.stream:
                del claimed[copy.queue]
        # Send from a port whose last frame was stored, so a long stored frame still follows each cut-through one
        cut_through = rng.random() < 0.5
        sources = [port for port in range(ports) if not state["last_cut"][port]]
        if not sources:
            continue
        src = rng.choice(sources)
        class_id = rng.choice(MEASURED_CLASSES)
        free = [port for port in range(ports) if queue_of(port, class_id) not in claimed]
        if not free:
            continue
        count = 1 if rng.random() < 0.4 or len(free) == 1 else rng.randint(2, len(free))
        destinations = rng.sample(free, min(count, len(free)))
        port_map = sum(1 << port for port in destinations)
        spec = forwarding.frame(src, port_map, rng.randint(65, 2000) if cut_through else rng.randint(1, 2000),
                                class_id=class_id, cut_through=cut_through)
        state["last_cut"][src] = cut_through
        for port in destinations:
            claimed[queue_of(port, class_id)] = spec.stream
        env.send(spec)
        sent += 1
        if sent % 20 == 0:
            env.log.info("mixed: %d measured frames and %d background frames queued by cycle %d", sent,
                         state["sent"], env.cycle())
    await env.wait_for(lambda: not claimed, 100_000, "measured copies sent")
    env.tx_listeners.remove(left)
    state["running"] = False
    env.set_backpressure(1.0)
    env.set_ingress_gaps(1.0)
    await env.drain(limit=100_000)


def check(env, watch, timings):
    missing = [timing for timing in timings if timing.latency is None or timing.note]
    over = watch.check_bounds()
    if missing:
        shown = "; ".join(f"queue {timing.queue} {timing.kind} from cycle {timing.start}: {timing.note}"
                          for timing in missing[:4])
        env.fail(f"{len(missing)} copies not timed: {shown}")
    if over:
        shown = "; ".join(f"queue {timing.queue} {timing.kind} from cycle {timing.start}: {timing.latency} edges, "
                          f"bound {timing.bound}" for timing in over[:4])
        env.fail(f"{len(over)} copies over their bound: {shown}")


@cocotb.test()
async def export_latency(dut):
    env = TopEnv(dut, watchdog=400_000)
    await env.start()
    watch = LatencyWatch(env, measured_queues(env))

    env.log.info("one measured frame at a time on an idle block")
    await plain_frames(env, watch)

    env.log.info("measured frames among background traffic with light sleep")
    await mixed_frames(env, watch, 60 if env.geometry.num_ports > 6 else 80)
    timings = watch.report("all")
    watch.running = False
    check(env, watch, timings)


@pytest.mark.parametrize("which", ["small", "large"])
def test_top_export_latency(which):
    run_top(which, __file__, "export_latency")
