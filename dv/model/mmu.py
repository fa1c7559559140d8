# Transaction-level reference model of the memory manager

import logging
from collections import deque
from dataclasses import dataclass, field
from enum import Enum

from .geometry import (
    BEAT_BYTES,
    BEATS_PER_CELL,
    CELL_BYTES,
    LAST_KEEPS,
    MAX_FRAME_LEN,
    RxUser,
    cells_of,
    queue_of,
    unpack_tx_user,
)

SPEED_10G = 4
RED_COLORS = (2, 3)
SCHEDULED_CLASSES = (6, 7)
GREEN_SHIFT = 0
YELLOW_SHIFT = -2
BACKLOG_MARK = 64

# Tolerances of the admission model, in cells and cycles
SHARED_SLACK = 256
UNCHARGED_WINDOW = 4096
BACKLOG_SLACK = 16


class ModelError(AssertionError):
    pass


class Verdict(Enum):
    ADMIT = "admit"
    REFUSE = "refuse"
    EITHER = "either"


@dataclass
class Settings:
    max_length: list
    speed: list
    scheduled: tuple = SCHEDULED_CLASSES
    overflow: tuple = SCHEDULED_CLASSES
    green_shift: int = GREEN_SHIFT
    yellow_shift: int = YELLOW_SHIFT
    backlog_mark: int = BACKLOG_MARK

    @classmethod
    def reset_values(cls, num_ports):
        return cls(max_length=[MAX_FRAME_LEN] * num_ports, speed=[SPEED_10G] * num_ports)


@dataclass
class Frame:
    number: int
    src: int
    user: RxUser
    start_cycle: int
    data: bytearray = field(default_factory=bytearray)
    beats: int = 0
    bad_cell: int | None = None
    bad_beat: int | None = None
    causes: set = field(default_factory=set)
    cut_through: bool = False
    ended: bool = False
    ended_copies: bool = False
    copies: list = field(default_factory=list)

    @property
    def cells_seen(self):
        return (self.beats + BEATS_PER_CELL - 1) // BEATS_PER_CELL


@dataclass
class Copy:
    frame: Frame
    port: int
    class_id: int
    verdict: Verdict = Verdict.ADMIT
    refused_cell: int | None = None
    charged: int = 0
    expected: bytes | None = None
    abort: bool = False
    delivered: bool = False

    @property
    def queue(self):
        return queue_of(self.port, self.class_id)

    def accepts(self, data, stream, abort):
        if self.expected is None or stream != self.frame.user.stream:
            return False
        if data == self.expected and abort == self.abort:
            return True

        # A cut-through copy with an open verdict may be cut at any later cell
        if self.optional and self.frame.cut_through and abort and data:
            return len(data) % CELL_BYTES == 0 and len(data) <= len(self.expected) \
                and data == self.expected[: len(data)]
        return False

    @property
    def optional(self):
        return self.verdict is Verdict.EITHER

    def describe(self):
        length = "?" if self.expected is None else len(self.expected)
        return (f"frame {self.frame.number} from port {self.frame.src} stream 0x{self.frame.user.stream:03x} "
                f"to queue ({self.port}, {self.class_id}), {length} bytes, abort {int(self.abort)}, "
                f"{self.verdict.value}")


@dataclass
class Grant:
    port: int
    class_id: int
    length: int
    bound: bool
    cycle: int
    idle: bool


@dataclass
class Delivery:
    copy: Copy
    grant: Grant
    first_cycle: int
    last_cycle: int


class MmuModel:
    """Predicts admission, discards and egress frames from observed arrivals and grants."""

    def __init__(self, geometry, log=None):
        self.geometry = geometry
        self.log = log or logging.getLogger("model")
        self.settings = Settings.reset_values(geometry.num_ports)
        self.stats = {}
        self.deliveries = []
        self.errors = []
        self.reset()

    # Core reset abandons every frame in the block
    def reset(self):
        ports = self.geometry.num_ports
        self.rx = [None] * ports
        self.queues = [dict() for _ in range(self.geometry.num_queues)]
        self.eligible = [0] * self.geometry.num_queues
        self.granted = [0] * self.geometry.num_queues
        self.grants = [deque() for _ in range(ports)]
        self.charged = [0] * self.geometry.num_queues
        self.uncharged = deque()
        self.backlog = 0
        self.backlog_cycle = 0
        self.frame_number = getattr(self, "frame_number", 0)
        self.recent = {}

    def bump(self, name, amount=1):
        self.stats[name] = self.stats.get(name, 0) + amount

    def fail(self, message):
        self.errors.append(message)
        self.log.error("model: %s", message)
        raise ModelError(message)

    # Ingress beats in the order the monitor saw them taken
    def rx_beat(self, port, cycle, data, keep, last, user):
        frame = self.rx[port]
        if frame is None:
            self.frame_number += 1
            frame = Frame(self.frame_number, port, RxUser.unpack(user), cycle)
            self.rx[port] = frame
            self.recent[frame.user.stream] = frame
        beat = frame.beats
        cell = beat // BEATS_PER_CELL
        frame.beats += 1

        # Stream rules of the beat
        if (not last and keep != 0xFF) or (last and keep not in LAST_KEEPS):
            self._mark_bad(frame, cell, "tkeep_gap")
        for lane in range(BEAT_BYTES):
            if keep >> lane & 1:
                frame.data.append(data >> (8 * lane) & 0xFF)
        if len(frame.data) > self.settings.max_length[port]:
            self._mark_bad(frame, cell, "over_length")
        if last and user & 1:
            self._mark_bad(frame, cell, "error_bit")
        if frame.cut_through and frame.bad_cell is not None:
            self._close_cut_through(frame)

        # Cut-through is decided when the first cell is complete and is not the last
        if beat == BEATS_PER_CELL - 1 and not last:
            self._first_cell(frame, cycle)
        if frame.cut_through and (beat % BEATS_PER_CELL == BEATS_PER_CELL - 1 or last):
            self._admit_cell(frame, cell, cycle)
        if last:
            self._frame_end(frame, cycle)
            self.rx[port] = None

    def _mark_bad(self, frame, cell, cause):
        # Only the causes of the beat that made the frame bad count
        if frame.bad_cell is None:
            frame.bad_cell = cell
            frame.bad_beat = frame.beats
            frame.causes.add(cause)
        elif frame.bad_beat == frame.beats:
            frame.causes.add(cause)

    def _destinations(self, frame):
        return [port for port in range(self.geometry.num_ports) if frame.user.port_map >> port & 1]

    def _first_cell(self, frame, cycle):
        user = frame.user
        destinations = self._destinations(frame)
        speeds_fit = all(self.settings.speed[frame.src] >= self.settings.speed[port] for port in destinations)
        if not (user.cut_through and destinations and speeds_fit and frame.bad_cell is None):
            return
        frame.cut_through = True
        self.bump("cut_through_frames")
        for port in destinations:
            copy = Copy(frame, port, user.class_id)
            copy.verdict = self._decide(frame, copy, 0, cycle)
            if copy.verdict is Verdict.REFUSE:
                self.bump("copies_refused")
                continue
            copy.charged = 1
            self.charged[copy.queue] += 1
            frame.copies.append(copy)
            self._enqueue(copy)
        self._add_backlog(len(frame.copies), cycle)

    def _admit_cell(self, frame, cell, cycle):
        # Cells after the first of a cut-through frame, while the frame is still good
        if cell == 0 or (frame.bad_cell is not None and cell >= frame.bad_cell):
            return
        for copy in frame.copies:
            if copy.refused_cell is not None:
                continue
            verdict = self._decide(frame, copy, cell, cycle)
            if verdict is Verdict.REFUSE:
                copy.refused_cell = cell
                copy.expected = bytes(frame.data[: cell * CELL_BYTES])
                copy.abort = True
                self._release(copy)
                continue
            if verdict is Verdict.EITHER:
                copy.verdict = Verdict.EITHER
            copy.charged += 1
            self.charged[copy.queue] += 1

    def _frame_end(self, frame, cycle):
        frame.ended = True
        destinations = self._destinations(frame)
        cells = cells_of(len(frame.data))
        if not destinations:
            self.bump("no_destination")
            return

        if frame.cut_through:
            self._close_cut_through(frame)
            return

        if frame.bad_cell is not None:
            for cause in frame.causes:
                self.bump("discard_" + cause)
            self.bump("discarded")
            self.uncharged.append((cycle, frame.bad_cell))
            return

        for port in destinations:
            copy = Copy(frame, port, frame.user.class_id)
            for cell in range(cells):
                verdict = self._decide(frame, copy, cell, cycle)
                if verdict is Verdict.REFUSE and copy.verdict is Verdict.ADMIT and cell == 0:
                    copy.verdict = Verdict.REFUSE
                    break
                if verdict is not Verdict.ADMIT:
                    copy.verdict = Verdict.EITHER
            if copy.verdict is Verdict.REFUSE:
                self.bump("copies_refused")
                continue
            copy.expected = bytes(frame.data)
            copy.charged = cells
            self.charged[copy.queue] += cells
            frame.copies.append(copy)
            self._enqueue(copy)
        if not frame.copies:
            self.uncharged.append((cycle, cells))
        self._add_backlog(len(frame.copies), cycle)

    def _close_cut_through(self, frame):
        # A bad cell ends every copy at once, and the egress may finish them before the ingress tlast
        if frame.ended_copies:
            return
        frame.ended_copies = True
        self.bump("cut_through_aborted" if frame.bad_cell is not None else "cut_through_whole")
        for copy in frame.copies:
            stop = frame.bad_cell
            if copy.refused_cell is not None and (stop is None or copy.refused_cell < stop):
                stop = copy.refused_cell
            if stop is None:
                copy.expected = bytes(frame.data)
            else:
                copy.expected = bytes(frame.data[: stop * CELL_BYTES])
                copy.abort = True

    def _enqueue(self, copy):
        queue = self.queues[copy.queue].setdefault(copy.frame.src, deque())
        queue.append(copy)
        self.eligible[copy.queue] += 1
        self.bump("copies_queued")

    # Admission under the reset settings, with a band where either outcome is accepted
    def _decide(self, frame, copy, cell, cycle):
        user = frame.user
        if cell == 0 and user.color in RED_COLORS:
            return Verdict.REFUSE
        scheduled = copy.class_id in self.settings.scheduled
        if scheduled and copy.class_id not in self.settings.overflow:
            return Verdict.REFUSE
        verdict = Verdict.ADMIT
        if cell == 0 and not scheduled and self._backlog_at(cycle) > self.settings.backlog_mark - BACKLOG_SLACK:
            verdict = Verdict.EITHER
        shift = self.settings.green_shift if user.color == 0 else self.settings.yellow_shift
        alpha = 2.0 ** shift
        queue_cells = self.charged[copy.queue]
        shared_low = sum(self.charged)
        shared_high = shared_low + self._recent_uncharged(cycle) + SHARED_SLACK
        room_high = alpha * (self.geometry.shared_size - shared_low)
        room_low = alpha * (self.geometry.shared_size - shared_high)
        if queue_cells >= room_high:
            return Verdict.REFUSE if verdict is Verdict.ADMIT and cell == 0 else Verdict.EITHER
        if queue_cells >= room_low:
            return Verdict.EITHER
        return verdict

    def _recent_uncharged(self, cycle):
        while self.uncharged and self.uncharged[0][0] < cycle - UNCHARGED_WINDOW:
            self.uncharged.popleft()
        return sum(cells for _, cells in self.uncharged)

    def _backlog_at(self, cycle):
        return max(0, self.backlog - (cycle - self.backlog_cycle))

    def _add_backlog(self, copies, cycle):
        self.backlog = self._backlog_at(cycle) + copies
        self.backlog_cycle = cycle

    # Scheduler grants in the order the scheduler saw them
    def grant(self, port, class_id, length, bound, cycle):
        queue = queue_of(port, class_id)
        if self.granted[queue] >= self.eligible[queue]:
            recent = [f"{d.copy.describe()} granted at {d.grant.cycle}" for d in self.deliveries
                      if d.copy.queue == queue][-3:]
            self.fail(f"grant at cycle {cycle} on queue ({port}, {class_id}) that holds no copy in the model "
                      f"({self.eligible[queue]} queued, {self.granted[queue]} granted before, "
                      f"last delivered: {recent})")
        self.granted[queue] += 1
        grant = Grant(port, class_id, length, bound, cycle, idle=not self.grants[port])
        self.grants[port].append(grant)
        return grant

    def port_busy(self, port):
        return bool(self.grants[port])

    # Egress frames as the sink collected them
    def tx_frame(self, port, tdata, tkeep, tuser, first_cycle, last_cycle):
        where = f"egress port {port} frame ending at cycle {last_cycle}"
        if not self.grants[port]:
            self.fail(f"{where}: no grant outstanding")
        grant = self.grants[port].popleft()

        # Beat shape
        beats = (len(tdata) + BEAT_BYTES - 1) // BEAT_BYTES
        data = bytearray()
        for beat in range(beats):
            lanes = range(beat * BEAT_BYTES, min(len(tdata), (beat + 1) * BEAT_BYTES))
            keep = sum(tkeep[lane] << (lane - beat * BEAT_BYTES) for lane in lanes)
            if beat < beats - 1 and keep != 0xFF:
                self.fail(f"{where}: tkeep 0x{keep:02x} on beat {beat} of {beats}")
            if beat == beats - 1 and keep not in LAST_KEEPS:
                self.fail(f"{where}: tkeep 0x{keep:02x} on the last beat")
            data += bytes(tdata[lane] for lane in lanes if tkeep[lane])
        users = [unpack_tx_user(value) for value in tuser]
        stream, class_id, _ = users[0]
        if any((s, c) != (stream, class_id) for s, c, _ in users):
            self.fail(f"{where}: tuser stream or class changes within the frame")
        if any(abort for _, _, abort in users[: -BEAT_BYTES]):
            self.fail(f"{where}: abort before the last beat")
        abort = users[-1][2]
        if class_id != grant.class_id:
            self.fail(f"{where}: class {class_id} but the grant at cycle {grant.cycle} was for class {grant.class_id}")

        # Match against the oldest copy of each ingress port on the queue
        queue = self.queues[queue_of(port, class_id)]
        copy = self._match(queue, bytes(data), stream, abort)
        if copy is None:
            heads = [c.describe() for src in sorted(queue) for c in list(queue[src])[:1]]
            elsewhere = self.frame_story(stream)
            self.fail(f"{where}: {len(data)} bytes stream 0x{stream:03x} abort {int(abort)} matches no "
                      f"head of queue ({port}, {class_id}); heads: {heads or 'none'}; "
                      f"copies of that stream in the model: {elsewhere or 'none'}")
        copy.delivered = True
        self._release(copy)

        # Export seen at the grant
        if not grant.bound and grant.length != len(data):
            self.fail(f"{where}: grant at cycle {grant.cycle} exported length {grant.length}, sent {len(data)}")
        if grant.bound and len(data) > grant.length:
            self.fail(f"{where}: sent {len(data)} bytes above the bound {grant.length}")

        delivery = Delivery(copy, grant, first_cycle, last_cycle)
        self.deliveries.append(delivery)
        self.bump("delivered")
        self.bump("delivered_cells", cells_of(len(data)))
        if abort:
            self.bump("delivered_aborted")
        return delivery

    def _match(self, queue, data, stream, abort):
        for src, copies in queue.items():
            skipped = []
            for copy in copies:
                if copy.accepts(data, stream, abort):
                    for dropped in skipped:
                        copies.remove(dropped)
                        self._release(dropped)
                        self.bump("copies_refused_either")
                    copies.remove(copy)
                    return copy
                if not copy.optional:
                    break
                skipped.append(copy)
        return None

    def _release(self, copy):
        self.charged[copy.queue] -= copy.charged
        copy.charged = 0

    def frame_story(self, stream):
        frame = self.recent.get(stream)
        if frame is None:
            return "no frame with that stream"
        user = frame.user
        copies = [f"({c.port}, {c.class_id}) {c.verdict.value} delivered {int(c.delivered)}" for c in frame.copies]
        return (f"frame {frame.number} from port {frame.src} at cycle {frame.start_cycle}, {len(frame.data)} bytes, "
                f"port map 0x{user.port_map:x}, class {user.class_id}, color {user.color}, "
                f"cut-through {int(frame.cut_through)}, bad cell {frame.bad_cell} {sorted(frame.causes)}, "
                f"copies {copies}")

    # Copies the model still expects
    def outstanding(self):
        waiting = []
        for queue in self.queues:
            for copies in queue.values():
                waiting += [copy for copy in copies if not copy.optional]
        return waiting

    def idle(self):
        return not self.outstanding() and not any(self.grants) and all(frame is None for frame in self.rx)

    def check_idle(self):
        waiting = self.outstanding()
        if waiting:
            self.fail(f"{len(waiting)} copies never left, first: {waiting[0].describe()}")
        for port, grants in enumerate(self.grants):
            if grants:
                self.fail(f"egress port {port}: {len(grants)} grants without a frame")
