# Transaction-level reference model of the memory manager

import logging
import math
from collections import deque
from dataclasses import dataclass, field

from .admission import (
    BACKLOG_SLACK,
    DECISION_LAG,
    RED_COLORS,
    Accounts,
    Band,
    Charge,
    Settings,
    SettingsTimeline,
    Verdict,
    combine,
)
from .geometry import (
    BEAT_BYTES,
    BEATS_PER_CELL,
    CELL_BYTES,
    LAST_KEEPS,
    NUM_CLASSES,
    RxUser,
    cells_of,
    queue_of,
    unpack_tx_user,
)
from .pages import PageLedger


# A flush takes effect within this many cycles of its register write
FLUSH_EFFECT_CYCLES = 16

# Cycles from a frame's enqueue as the model sees it to the enqueue in the design
ENQUEUE_LAG = 2 * DECISION_LAG

# Cycles from a cut request to the cycle from which the copy's charges are out of DEPTH and INGRESS_SHARED
CUT_DROP_CYCLES = 7
CUT_FLUSH_EXTRA = 9
CUT_WALKER_EXTRA = 10

# Cycles from a frame's last beat at the port within which the tests take its writer end to be taken
WRITER_END_CYCLES = DECISION_LAG + 2


def cut_return_cycles(geometry, source):
    """Cycles from the request of a cut of this source ("drop", "flush" or "walker") to its return."""
    ports = geometry.num_ports
    if source == "drop":
        return CUT_DROP_CYCLES
    if source == "flush":
        return ports + CUT_FLUSH_EXTRA
    return ports + CUT_WALKER_EXTRA + (ports + 3) // 2


class ModelError(AssertionError):
    pass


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
    writer_stopped: bool = False
    stop_cell: int | None = None
    copies: list = field(default_factory=list)
    pending: list = field(default_factory=list)
    charges: list = field(default_factory=list)
    pages_low: int = 0
    pages_high: int = 0
    unpaid_entry: list | None = None
    late_walk: dict | None = None
    walk_before: int = 0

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
    open_cell: int | None = None
    reason: str = ""
    charge: Charge | None = None
    checks: dict = field(default_factory=dict)
    open_reasons: set = field(default_factory=set)
    expected: bytes | None = None
    abort: bool = False
    delivered: bool = False
    enqueued: int = 0
    flushed: bool = False
    flush_open: bool = False
    cut_known: int | None = None
    cut_due: int | None = None
    cut_cycles: int = 0
    lingering: list = field(default_factory=list)

    @property
    def queue(self):
        return queue_of(self.port, self.class_id)

    @property
    def charged(self):
        return self.charge.cells if self.charge else 0

    def accepts(self, data, stream, abort):
        frame = self.frame
        if stream != frame.user.stream:
            return False
        if self.expected is not None and data == self.expected and abort == self.abort:
            return True

        # A cut-through copy with an open decision may be cut at that cell or a later one
        if not (frame.cut_through and self.open_cell is not None and abort and data):
            return False
        cells = len(data) // CELL_BYTES
        last = min(cell for cell in (self.refused_cell, frame.bad_cell, frame.cells_seen) if cell is not None)
        return len(data) % CELL_BYTES == 0 and max(1, self.open_cell) <= cells <= last \
            and data == bytes(frame.data[: len(data)])

    @property
    def optional(self):
        # The copy may never show: a store-and-forward copy with an open decision, or a cut-through one open at its
        # first cell, or one that a flush may have removed
        if self.flush_open:
            return True
        if self.verdict is not Verdict.EITHER:
            return False
        return not self.frame.cut_through or self.open_cell == 0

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
    length: int = 0
    abort: bool = False


@dataclass
class Flush:
    queue: int
    start: int
    cycle: int
    copies: list
    in_flight: int
    opened: list = field(default_factory=list)
    carried: list = field(default_factory=list)
    grants: int = 0
    removed: list = field(default_factory=list)
    done: int | None = None


class MmuModel:
    """Predicts admission, discards and egress frames from observed arrivals and grants."""

    def __init__(self, geometry, log=None):
        self.geometry = geometry
        self.log = log or logging.getLogger("model")
        self.stats = {}
        self.refused = []
        self.held = frozenset()
        self.deliveries = []
        self.errors = []
        self.allocated_pages = None
        self.clock = None
        self.access = None
        self.decision_listeners = []
        self.frame_listeners = []
        self.enqueue_listeners = []
        self.open_reasons = set()
        self.timeline = SettingsTimeline(Settings.reset_values(geometry))
        self.pages = PageLedger(geometry, self.log)
        self.reset()

    @property
    def settings(self):
        return self.timeline.active

    # Core reset abandons every frame in the block and returns every setting to its reset value
    def reset(self):
        ports = self.geometry.num_ports
        self.rx = [None] * ports
        self.queues = [dict() for _ in range(self.geometry.num_queues)]
        self.eligible = [0] * self.geometry.num_queues
        self.granted = [0] * self.geometry.num_queues
        self.grants = [deque() for _ in range(ports)]
        self.sent = [0] * self.geometry.num_queues
        self.flushes = []
        self.flushing = {}
        self.accounts = Accounts(self.geometry)
        self.accounts.allocated = self.allocated_pages
        self.timeline = SettingsTimeline(Settings.reset_values(self.geometry))
        self.backlog = [0, 0]
        self.backlog_cycle = 0
        self.backlog_history = deque()
        self.decision_cache = {}
        self.decision_cycle = None
        self.cell_copies = 0
        self.single_candidate = True
        self.now = 0
        self.version = getattr(self, "version", 0) + 1
        self.frame_number = getattr(self, "frame_number", 0)
        self.recent = {}
        self.pages.reset()

    def set_page_source(self, allocated):
        """Give the model a function that returns the allocated pages seen at the current edge."""
        self.allocated_pages = allocated
        self.accounts.allocated = allocated

    def set_clock(self, clock):
        """Give the model a function that returns the current cycle, for returns that are due later."""
        self.clock = clock

    def advance(self, cycle):
        """Drop the returns due by a cycle from the high bounds, but none due after the start of a register access
        that is running or has just ended, because the value it shows may be older."""
        access = self.access
        if access is not None and (access[1] is None or cycle <= access[1]):
            cycle = min(cycle, access[0])
        self.accounts.settle(cycle)

    def access_started(self, cycle):
        self.access = (cycle, None)
        self.advance(cycle)

    def access_ended(self, cycle):
        if self.access is not None:
            self.access = (self.access[0], cycle)

    def bump(self, name, amount=1):
        self.stats[name] = self.stats.get(name, 0) + amount

    def fail(self, message):
        self.errors.append(message)
        self.log.error("model: %s", message)
        raise ModelError(message)

    # Settings
    def commit(self, settings, cycle):
        """Start applying new settings, as a write of COMMIT.APPLY at this cycle that the check accepts."""
        self.timeline.start(settings, cycle)
        self.version += 1

    def commit_applied(self, cycle):
        """The commit is known to be applied by this cycle."""
        self.timeline.applied(cycle)
        self.timeline.candidates(cycle)
        self.version += 1

    def commit_cancelled(self):
        self.timeline.cancel()
        self.version += 1

    def commit_held(self, cycle):
        """Whether a commit that lowers the shared size or a reservation must still be pending, its shared use above
        the new size."""
        commit = self.timeline.commit
        if commit is None or not commit.lowers:
            return False
        return self.accounts.shared_use(commit.new.reservation, cycle).low > commit.new.shared_size

    # Ingress beats in the order the monitor saw them taken
    def rx_beat(self, port, cycle, data, keep, last, user):
        self.now = cycle
        self.advance(cycle)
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
        if frame.bad_cell is not None:
            self._bad_frame(frame, cycle)

        # Each good cell is decided for all its copies once complete
        if (beat % BEATS_PER_CELL == BEATS_PER_CELL - 1 or last) and frame.bad_cell is None:
            if cell == 0:
                self._first_cell(frame, cycle, last)
            else:
                self._next_cell(frame, cell, cycle)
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

    def _first_cell(self, frame, cycle, last):
        user = frame.user
        destinations = self._destinations(frame)
        if not destinations:
            return
        speeds = self.settings.speed
        speeds_fit = all(speeds[frame.src] >= speeds[port] for port in destinations)
        frame.cut_through = user.cut_through and not last and speeds_fit
        if frame.cut_through:
            self.bump("cut_through_frames")
        self.cell_copies = 0
        for port in destinations:
            copy = Copy(frame, port, user.class_id)
            if not self._decide_cell(frame, copy, 0, cycle):
                continue
            if frame.cut_through:
                frame.copies.append(copy)
                self._enqueue(copy)
            else:
                frame.pending.append(copy)
        self._update_pages(frame)
        if frame.cut_through:
            self._add_backlog(frame.copies, cycle)

    def _next_cell(self, frame, cell, cycle):
        copies = frame.copies if frame.cut_through else frame.pending
        self.cell_copies = 0
        refused = []
        stored_sure = stored_maybe = False
        for copy in list(copies):
            # A cut copy may still be charged for a cell that admission decides before the cut reaches it
            if copy.cut_known is not None:
                if cycle < copy.cut_due and not frame.ended_copies:
                    stored_maybe = True
                self._charge_on_the_way(copy, cycle)
                continue

            # A writer whose every copy has ended stores no more of its frame, a cut-through copy cut at an open
            # decision may already have left, and a flushed one is charged no more
            if frame.writer_stopped or copy.delivered or copy.flushed:
                continue
            if copy.refused_cell is None:
                self._decide_cell(frame, copy, cell, cycle)
                if copy.refused_cell is None:
                    stored_sure |= self.last_verdict is Verdict.ADMIT
                    stored_maybe = True
                    continue
            if frame.cut_through:
                refused.append(copy)

        # Refused copies pay for the cell only when the writer stores it, which needs a copy that admits it
        if stored_maybe:
            for copy in refused:
                self._charge_refused(frame, copy, cycle, stored_sure)
        self._update_pages(frame)

    def _charge_refused(self, frame, copy, cycle, stored=True):
        """Charge a stored cell to a refused cut-through copy, which stays queued and pays for every page of its
        frame. A cell that only an open decision admits may not be stored, so its charge is open.

        No decision is made. The specification does not say whether such a cell counts in I(p) where it falls in
        the shared part, so the model accepts both.
        """
        if copy.charge is None or not copy.charge.live:
            return
        if not stored:
            self.accounts.unsure(copy.charge, copy.charge.cells)
        shared = []
        for settings in self.timeline.all():
            reserved = settings.reservation[copy.queue]
            if not settings.profiles[copy.class_id].scheduled:
                shared.append(1)
                continue
            depth = self.accounts.queue_band(copy.queue, cycle, frame.src, 0, 0, 0)
            within = depth.below(reserved, reserved)
            shared += [0] if within is Verdict.ADMIT else [1] if within is Verdict.REFUSE else [0, 1]
        self.accounts.charge(copy.charge, cycle, 0, max(shared), copy.charge.sure and stored)
        self.bump("refused_cells_charged")
        self.version += 1

    def _decide_cell(self, frame, copy, cell, cycle):
        """Decide one cell of a copy and charge it. Return False when the copy is dropped."""
        verdict, shared_low, shared_high, reason = self._decide(frame, copy, cell, cycle)
        self.last_verdict = verdict
        if verdict is not Verdict.ADMIT:
            copy.open_reasons |= self.open_reasons
        for listener in self.decision_listeners:
            listener(copy, cell, verdict, cycle)
        if verdict is Verdict.REFUSE:
            copy.refused_cell = cell
            copy.reason = reason
            self.refused.append(copy)
            self.bump("copies_refused")
            self.bump("refused_" + reason)
            if frame.cut_through and cell > 0:
                # A refused cut-through copy is sent cut short, and stays charged until its last beat. The caller
                # charges it the refused cell once the cell's other copies are decided.
                copy.expected = bytes(frame.data[: cell * CELL_BYTES])
                copy.abort = True
                return True
            if copy.charge is not None:
                self.accounts.give_back(copy.charge, cycle, early=True)
            if copy in frame.pending:
                frame.pending.remove(copy)
            return False

        if verdict is Verdict.EITHER:
            if copy.open_cell is None:
                copy.open_cell = cell
            copy.verdict = Verdict.EITHER
            self._may_end_unpaid(frame, copy, cycle)
        if copy.charge is None:
            copy.charge = Charge(copy.queue, frame.src)
            frame.charges.append(copy.charge)
        self.accounts.charge(copy.charge, cycle, shared_low, shared_high, verdict is Verdict.ADMIT)
        self.cell_copies += shared_high
        self.version += 1
        return True

    def _may_end_unpaid(self, frame, copy, cycle):
        """A store-and-forward copy that an open decision may refuse can leave the pages of its frame unpaid, when no
        other copy surely pays for them."""
        if frame.cut_through or copy.charge is None:
            return
        others = [charge for charge in frame.charges if charge.live and charge is not copy.charge]
        if any(charge.sure and charge.cells >= copy.charge.cells for charge in others):
            return
        self.accounts.may_end_unpaid(id(frame), cycle + DECISION_LAG, copy.charge.cells)

    def _update_pages(self, frame, ended=None):
        """Set the pages that the live copies of a frame pay for. Copies that end at the ingress end when the design
        decides their cell, at most the decision lag after the model saw it."""
        live = [charge for charge in frame.charges if charge.live]
        high = max((charge.cells for charge in live), default=0)
        low = max((charge.cells if charge.sure else charge.floor for charge in live), default=0)
        ended = self.now + DECISION_LAG if ended is None else ended
        return self.accounts.set_frame_pages(frame, low, high, ended)

    def _bad_frame(self, frame, cycle):
        if frame.cut_through:
            # A stopped writer ends with the frame's last beat, whatever the beats before it were
            if not frame.writer_stopped:
                self._close_cut_through(frame)
            return

        # Charges of a discarded frame are returned by the time its last beat is taken
        for copy in frame.pending:
            self.accounts.unsure(copy.charge)
        self._update_pages(frame)

    def _frame_end(self, frame, cycle):
        frame.ended = True
        for listener in self.frame_listeners:
            listener(frame)
        if not self._destinations(frame):
            self.bump("no_destination")
            return

        if frame.cut_through:
            self._close_cut_through(frame)
            return

        if frame.bad_cell is not None:
            for cause in frame.causes:
                self.bump("discard_" + cause)
            self.bump("discarded")
            for copy in frame.pending:
                self.accounts.give_back(copy.charge, cycle)
            frame.pending = []
            self._update_pages(frame)
            return

        for copy in frame.pending:
            copy.expected = bytes(frame.data)
            frame.copies.append(copy)
            self._enqueue(copy)
        frame.pending = []
        if not frame.copies:
            self.bump("frames_refused")
        self._add_backlog(frame.copies, cycle)

    def _close_cut_through(self, frame):
        # A bad cell ends every copy at once, and the egress may finish them before the ingress tlast
        if frame.ended_copies:
            return
        frame.ended_copies = True
        self.bump("cut_through_aborted" if frame.bad_cell is not None else "cut_through_whole")

        # A cut that reaches admission after the last cell was decided returns its charges at the writer end
        writer_end = self.now + WRITER_END_CYCLES
        for copy in frame.copies:
            if copy.cut_due is not None and self.now < copy.cut_due:
                # A lone walker's finish, which the writer end waits behind, comes by the writer end
                if copy.cut_due == math.inf:
                    copy.cut_due = writer_end + copy.cut_cycles
                    self._bound_unpaid(frame, copy)
                for entry in copy.lingering:
                    entry.due = max(min(entry.due, copy.cut_due), writer_end)
        if frame.late_walk is not None:
            frame.late_walk["entry"][0] = writer_end
        for copy in frame.copies:
            if copy.flushed or copy.delivered:
                self._release(copy)
                continue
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
        copy.enqueued = self.now
        self.eligible[copy.queue] += 1
        self.bump("copies_queued")
        for listener in self.enqueue_listeners:
            listener(copy)

        # A copy that reaches the queue around the time a flush takes effect may be removed or stay
        flush = self.flushing.get(copy.queue)
        if flush is not None and self.now <= flush.cycle + FLUSH_EFFECT_CYCLES:
            copy.flush_open = True
            flush.opened.append(copy)

    # Admission of one cell of one copy, under every set of settings that can be active
    def _decide(self, frame, copy, cell, cycle):
        candidates = self.timeline.candidates(cycle, lambda new: self.commit_held(cycle))
        self.single_candidate = len(candidates) == 1
        self.open_reasons = set()
        results = [self._decide_under(settings, frame, copy, cell, cycle) for settings in candidates]
        self.open_reasons |= {result[3] for result in results if result[3]}
        verdict = combine(result[0] for result in results)
        shared_low = min(result[1] for result in results)
        shared_high = max(result[2] for result in results)
        reason = next((result[3] for result in results if result[3]), "")
        return verdict, shared_low, shared_high, reason

    def _decide_under(self, settings, frame, copy, cell, cycle):
        queue = copy.queue
        profile = settings.profiles[copy.class_id]
        reserved = settings.reservation[queue]
        red = cell == 0 and frame.user.color in RED_COLORS
        own = copy.charged
        returns = 0 if copy.port in self.held else min(DECISION_LAG, self.accounts.queue_high[queue] - own)
        depth = self.accounts.queue_band(queue, cycle, frame.src, self._in_flight(queue=queue), returns,
                                         self._growth(frame.src, queue))
        within = depth.below(reserved, reserved) if profile.scheduled else Verdict.REFUSE

        # Red frames are refused for every copy, and reserved cells are exempt from every other limit
        if red:
            if within is Verdict.REFUSE:
                return Verdict.REFUSE, 0, 0, "red"
            self.open_reasons.add("red")
            return Verdict.EITHER, 0, 0, ""
        if within is Verdict.ADMIT:
            return Verdict.ADMIT, 0, 0, ""
        shared_low = 1 if within is Verdict.REFUSE else 0
        if profile.scheduled and not profile.overflow:
            verdict = Verdict.REFUSE
            reason = "threshold"
        else:
            verdict, reason = self._shared_rule(settings, frame, copy, cell, cycle, depth, reserved,
                                                within is Verdict.REFUSE)
        if within is Verdict.EITHER:
            if verdict is Verdict.REFUSE:
                self.open_reasons.add(reason)
            verdict = Verdict.ADMIT if verdict is Verdict.ADMIT else Verdict.EITHER
            reason = ""
        return verdict, shared_low, 1, reason

    def _shared_rule(self, settings, frame, copy, cell, cycle, depth, reserved, shared):
        profile = settings.profiles[copy.class_id]
        checks = []

        # Backlog, for best-effort copies at the first cell of a frame
        if cell == 0 and not profile.scheduled:
            checks.append((self._backlog_band(cycle).below(settings.backlog_mark + 1, settings.backlog_mark + 1),
                           "backlog"))

        # Shared threshold, with the delayed shared use
        if self.decision_cycle != cycle:
            self.decision_cache = {}
            self.decision_cycle = cycle
        used = self.decision_cache.get(id(settings))
        if used is None:
            senders = sum(1 for grants in self.grants if grants)
            used = self.accounts.shared_use_band(cycle, settings.reservation, self._in_flight(),
                                                 self._growth(frame.src), senders)
            self.decision_cache[id(settings)] = used
        alpha = profile.alpha(frame.user.color)
        room = Band(alpha * (settings.shared_size - used.high), alpha * (settings.shared_size - used.low))
        threshold = depth.below(room.low, room.high)
        offset = 0
        if profile.scheduled and reserved:
            # Whether the overflow compare takes Q or its shared part is open, so either is accepted
            offset = reserved
            shared_part = Band(depth.low - reserved, depth.high - reserved).below(room.low, room.high)
            threshold = combine([threshold, shared_part])
        checks.append((threshold, "threshold"))
        if threshold is Verdict.EITHER and self.single_candidate and shared:
            # Cells of other ports charged lately may not be decided yet
            base = -self.accounts.recent_queue[copy.queue].sum(cycle, without=frame.src) - offset
            snapshot = [(charge, charge.cells, charge.cells, charge.sure) for charge in self.accounts.live_in[copy.queue]]
            self._keep_check(copy, "threshold", cell, cycle, base, room.high, snapshot)

        # Ingress limit on shared cells
        ingress = self.accounts.ingress_band(frame.src, self._in_flight(src=frame.src),
                                             self._ingress_returns(frame), self.cell_copies)
        limit = settings.ingress_limit[frame.src]
        checks.append((ingress.below(limit, limit), "ingress_limit"))
        if checks[-1][0] is Verdict.EITHER and self.single_candidate and shared:
            snapshot = [(charge, charge.shared_sure, charge.cells, charge.sure)
                        for charge in self.accounts.live_from[frame.src]]
            self._keep_check(copy, "ingress limit", cell, cycle, -self.cell_copies, limit, snapshot)

        # Keep every check that can refuse, because the specification ranks no reason above another
        self.open_reasons |= {reason for verdict, reason in checks if verdict is not Verdict.ADMIT}
        for verdict, reason in checks:
            if verdict is Verdict.REFUSE:
                return verdict, reason
        if any(verdict is Verdict.EITHER for verdict, _ in checks):
            return Verdict.EITHER, ""
        return Verdict.ADMIT, ""

    def _keep_check(self, copy, kind, cell, cycle, base, limit, snapshot):
        # Keep the last open decision of each kind with the copies that it depends on, so that it can be checked
        # once the egress shows which of them were admitted and when they ended
        copy.checks[kind] = (cell, cycle, base, limit, snapshot)

    def _check_admitted(self, copy, cells, where):
        """A copy was admitted for this many cells: each open decision of it must still have been allowed."""
        copy.charge.admitted = cells
        checks, copy.checks = copy.checks, {}
        for kind, (cell, cycle, base, limit, snapshot) in checks.items():
            if cell >= cells:
                continue

            # Count the copies that were sure then or were admitted since, and had not ended by the decision
            resolved = base
            for charge, count, total, sure in snapshot:
                if charge.ended is not None and charge.ended <= cycle + DECISION_LAG:
                    continue
                if charge is copy.charge:
                    resolved += cell if kind == "threshold" else min(count, cell)
                elif sure:
                    resolved += count
                elif charge.admitted:
                    resolved += max(0, count - max(0, total - charge.admitted))
            if resolved >= limit:
                account = "I(p)" if kind == "ingress limit" else "Q"
                self.fail(f"{where}: {copy.describe()} had cell {cell} admitted with {account} at least {resolved} "
                          f"against a {kind} of at most {limit:.1f}, counting the copies since sent")

    def _in_flight(self, queue=None, src=None):
        """Cells that copies being sent may return before a decision made now takes effect."""
        total = 0
        for port, grants in enumerate(self.grants):
            for grant in grants:
                granted = queue_of(port, grant.class_id)
                if queue is not None and granted != queue:
                    continue
                heads = [copies[0] for source, copies in self.queues[granted].items() if copies
                         and (src is None or source == src)]
                total += max((copy.charged for copy in heads), default=0)
        return total

    def _ingress_returns(self, frame):
        # Shared cells of this port's other copies on ports that may be granted before the decision
        by_port = self.accounts.ingress_by_port[frame.src]
        own = [0] * self.geometry.num_ports
        for charge in frame.charges:
            if charge.live:
                own[charge.queue // NUM_CLASSES] += charge.ingress_high
        others = sum(by_port[port] - own[port] for port in range(self.geometry.num_ports) if port not in self.held)
        return min(DECISION_LAG, others)

    def hold(self, ports):
        """Egress ports that the scheduler will not grant until released, which lets decisions on them be exact."""
        self.held = frozenset(ports)

    def _growth(self, src, queue=None):
        """Cells that frames arriving now on other ports may have decided ahead of a cell seen now, at one cell in
        eight cycles a port. Frames that start later are taken to be decided later."""
        step = DECISION_LAG // BEATS_PER_CELL + 1
        total = 0
        for port, frame in enumerate(self.rx):
            if frame is None or port == src or frame.bad_cell is not None:
                continue
            if queue is None:
                total += step * bin(frame.user.port_map).count("1")
            elif frame.user.class_id == queue % NUM_CLASSES and frame.user.port_map >> (queue // NUM_CLASSES) & 1:
                total += step
        return total

    # Enqueue backlog, estimated from copies handed on and one enqueue per cycle, the sure copies for the low bound
    def _backlog_at(self, cycle):
        return [max(0, level - (cycle - self.backlog_cycle)) for level in self.backlog]

    def _add_backlog(self, copies, cycle):
        sure = sum(1 for copy in copies if copy.verdict is Verdict.ADMIT)
        low, high = self._backlog_at(cycle)
        self.backlog = [low + sure, high + len(copies)]
        self.backlog_cycle = cycle
        self.backlog_history.append((cycle, *self.backlog))

    def _backlog_band(self, cycle):
        # The design may hand copies on up to DECISION_LAG cycles after the model, so only older copies are sure
        history = self.backlog_history
        while len(history) > 1 and history[1][0] <= cycle - 2 * DECISION_LAG:
            history.popleft()
        low_now, high_now = self._backlog_at(cycle)
        past = [entry for entry in history if entry[0] <= cycle - DECISION_LAG]
        low = max(0, past[-1][1] - (cycle - past[-1][0]) - DECISION_LAG) if past else 0
        high = max([entry[2] for entry in history] + [high_now]) + DECISION_LAG + BACKLOG_SLACK
        return Band(low, high)

    # Accounts as the registers show them
    def depth(self, queue):
        return Band(self.accounts.queue_low[queue], self.accounts.queue_high[queue])

    def ingress_shared(self, port):
        return Band(self.accounts.ingress_low[port], self.accounts.ingress_high[port])

    def reserved_use(self):
        reservation = self.settings.reservation
        return Band(sum(min(low, reserved) for low, reserved in zip(self.accounts.queue_low, reservation)),
                    sum(min(high, reserved) for high, reserved in zip(self.accounts.queue_high, reservation)))

    def charged_pages(self):
        """Stored cells of the frames with a queued copy, the fewest the design can hold, for the third invariant.

        Every queued copy of a frame pays for every page of it, so these are the pages charged to some queue, and
        free plus uncharged pages are exactly the other pages.
        """
        return self.accounts.pages_low

    def reserved_unused(self):
        """Reserved pages not yet used, the least that free_count must hold, for the third invariant."""
        least = None
        for settings in self.timeline.all():
            unused = sum(max(0, reserved - high) for reserved, high in zip(settings.reservation,
                                                                           self.accounts.queue_high))
            least = unused if least is None else min(least, unused)
        return least

    def sending_cells(self):
        """Cells charged to the copies being sent, which lone walkers free as they read them."""
        return self._in_flight()

    def uncharged(self, cycle):
        return self.accounts.uncharged(cycle, self.sending_cells())

    def reservations_set(self):
        return any(any(settings.reservation) for settings in self.timeline.all())

    # Scheduler grants in the order the scheduler saw them
    def grant(self, port, class_id, length, bound, cycle):
        self.now = cycle
        queue = queue_of(port, class_id)
        if self.granted[queue] >= self.eligible[queue]:
            recent = [f"{d.copy.describe()} granted at {d.grant.cycle}" for d in self.deliveries
                      if d.copy.queue == queue][-3:]
            refused = [copy.describe() + f" refused at cell {copy.refused_cell} ({copy.reason})"
                       for copy in self.refused if copy.queue == queue][-2:]
            self.fail(f"grant at cycle {cycle} on queue ({port}, {class_id}) that holds no copy in the model "
                      f"({self.eligible[queue]} queued, {self.granted[queue]} granted before, "
                      f"last delivered: {recent}, last refused: {refused or 'none'})")
        self.granted[queue] += 1
        flush = self.flushing.get(queue)
        if flush is not None:
            flush.grants += 1
        grant = Grant(port, class_id, length, bound, cycle, idle=not self.grants[port])
        self.grants[port].append(grant)
        return grant

    def port_busy(self, port):
        return bool(self.grants[port])

    # Queue flushes, from the register write to the status that shows them done
    def flush_write(self, queue, start, cycle):
        """A flush of a queue was written between these cycles. Copies enqueued since ENQUEUE_LAG before the write
        may reach the design's queue after the flush takes effect, so they may stay."""
        if queue in self.flushing:
            self.fail(f"flush of queue {queue} written at cycle {cycle} while the model has one running")
        self.now = max(self.now, cycle)
        copies = [copy for copies in self.queues[queue].values() for copy in copies]
        flush = Flush(queue, start, cycle, copies, self.granted[queue] - self.sent[queue])
        for copy in copies:
            # A copy that an earlier flush may have removed is as open as one enqueued around the write
            if copy.flush_open:
                flush.carried.append(copy)
            if copy.enqueued >= start - ENQUEUE_LAG or copy.flush_open:
                copy.flush_open = True
                flush.opened.append(copy)

            # Any copy may be removed, and its charges returned, before the status shows the flush done. A copy
            # of an active writer returns what it was charged before the cut as well.
            if copy.charge is not None:
                self.accounts.unsure(copy.charge)
            self._update_pages(copy.frame, start)
        self.flushing[queue] = flush
        self.flushes.append(flush)
        self.version += 1
        return flush

    def flush_band(self, queue, flush=None):
        """Fewest and most copies the running flush of a queue may remove."""
        flush = flush or self.flushing[queue]
        taken = flush.in_flight + flush.grants
        sure = len([copy for copy in flush.copies if copy not in flush.opened])
        total = len(flush.copies) + len([copy for copy in flush.opened if copy not in flush.copies])
        return max(0, sure - taken), max(0, total - taken)

    def flush_done(self, queue, removed, cycle):
        """The flush of a queue is done and removed this many copies. Return the copies the model removed."""
        flush = self.flushing.pop(queue, None)
        if flush is None:
            self.fail(f"flush of queue {queue} done at cycle {cycle} without a write")
        self.now = max(self.now, cycle)
        flush.done = cycle
        least, most = self.flush_band(queue, flush)
        if not least <= removed <= most:
            self.fail(f"flush of queue {queue} done at cycle {cycle} removed {removed} copies, model {least} to "
                      f"{most} ({len(flush.copies)} queued at the write, {flush.in_flight} being sent, "
                      f"{flush.grants} granted since, {len(flush.opened)} enqueued around the write)")

        # Grants take the oldest copies, so the removed ones are known when one ingress port fills the queue or no
        # grant is involved. Otherwise the copies stay optional and give back their charges when passed over.
        candidates = flush.copies + [copy for copy in flush.opened if copy not in flush.copies]
        sources = {copy.frame.src for copy in candidates}
        taken = flush.in_flight + flush.grants
        if len(sources) > 1 and taken:
            for copy in candidates:
                copy.flush_open = not copy.delivered
            self.eligible[queue] -= removed
            self.bump("copies_flushed", removed)
            self.version += 1
            return []
        ordered = sorted(candidates, key=lambda copy: copy.enqueued)
        rest = ordered[taken:]
        sure = [copy for copy in rest if copy not in flush.opened]
        unsure = [copy for copy in rest if copy in flush.opened]
        extra = removed - len(sure)
        for copy in ordered:
            copy.flush_open = False
        if flush.carried and not taken:
            # Carried copies are gone after this flush whichever flush removed them, so only the copies enqueued
            # around the write stay open when the count cannot tell
            late = [copy for copy in unsure if copy not in flush.carried]
            gone = sure + flush.carried
            if extra - len(flush.carried) >= len(late):
                gone += late
            else:
                for copy in late:
                    copy.flush_open = extra > 0
        elif extra == len(unsure) or len(sources) == 1:
            gone = sure + unsure[:extra]
        else:
            gone = sure
            for copy in unsure:
                copy.flush_open = extra > 0
        for copy in gone:
            self._remove_flushed(copy, cycle)
            flush.removed.append(copy)
        self.eligible[queue] -= removed
        self.bump("copies_flushed", removed)
        self.version += 1
        return flush.removed

    def _remove_flushed(self, copy, cycle):
        copies = self.queues[copy.queue][copy.frame.src]
        copies.remove(copy)
        copy.flushed = True

        # A removed copy whose writer is still active is cut, by a removal no later than the status
        frame = copy.frame
        if not (frame.cut_through and not frame.ended_copies):
            self._release(copy, cycle)
            return
        self._cut(copy, cycle, cut_return_cycles(self.geometry, "flush"))
        self._stop_writer(frame)

    def _cut(self, copy, known, cycles, open_ended=False):
        """A cut-through copy ended while its writer is active, by a cut request no later than a cycle.

        The cut returns every charge of the copy within the given cycles of the request, the cells admitted while it
        was on its way included. The model sees neither the request nor the decisions, so the charges leave the low
        bounds at once and the high bounds when they are due. The frame's pages count in U within the same time when
        no copy pays for them any more. An open-ended cut has no due cycle until the testbench gives a bound on its
        request or the writer ends.
        """
        frame = copy.frame
        charge = copy.charge
        copy.cut_known = known
        copy.cut_cycles = cycles
        copy.cut_due = math.inf if open_ended else known + cycles
        if charge is not None and charge.live:
            copy.lingering.append(self.accounts.cut(charge, known, copy.cut_due))
        entry = self._update_pages(frame, copy.cut_due - min(cycles, self.geometry.released_gap))
        if entry is not None and open_ended:
            frame.unpaid_entry = entry
        self.bump("copies_cut")
        self.version += 1

    def walker_finished(self, frame, cycle):
        """The walker of a lone cut copy of a frame raised its finish by a cycle, as the testbench sees from its last
        free and its last beat."""
        for copy in frame.copies:
            if copy.cut_due == math.inf:
                copy.cut_due = cycle + copy.cut_cycles
                for entry in copy.lingering:
                    entry.due = copy.cut_due
                self._bound_unpaid(frame, copy)
        self.version += 1

    def _bound_unpaid(self, frame, copy):
        if frame.unpaid_entry is not None and frame.unpaid_entry[0] == math.inf:
            frame.unpaid_entry[0] = copy.cut_due - min(copy.cut_cycles, self.geometry.released_gap)

    def _charge_on_the_way(self, copy, cycle):
        # A cell that admission decides before the cut arrives is charged and comes back with the cut
        if cycle < copy.cut_due and not copy.frame.ended_copies:
            copy.lingering.append(self.accounts.linger(copy.queue, copy.frame.src, 1, 1, copy.cut_due))
            if copy.frame.late_walk is not None and copy.frame.late_walk["copy"] is copy:
                copy.frame.late_walk["stored"] += 1
                self._late_pages(copy.frame)
            self.version += 1

    def _stop_writer(self, frame):
        # A writer left with no copy stores no more of its frame, but it ends only with the frame's last beat
        if frame.writer_stopped or not all(copy.flushed or copy.delivered for copy in frame.copies):
            return
        frame.writer_stopped = True
        frame.stop_cell = frame.cells_seen
        self.bump("writers_stopped")

    # Egress frames as the sink collected them
    def tx_frame(self, port, tdata, tkeep, tuser, first_cycle, last_cycle):
        self.now = last_cycle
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
        self.sent[copy.queue] += 1
        if copy.charge is not None:
            self._check_admitted(copy, cells_of(len(data)), where)
        self._copy_ended(copy, last_cycle, cells_of(len(data)))

        # Export seen at the grant
        if not grant.bound and grant.length != len(data):
            self.fail(f"{where}: grant at cycle {grant.cycle} exported length {grant.length}, sent {len(data)}")
        if grant.bound and len(data) > grant.length:
            self.fail(f"{where}: sent {len(data)} bytes above the bound {grant.length}")

        delivery = Delivery(copy, grant, first_cycle, last_cycle, len(data), abort)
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
                        if dropped.charge is not None:
                            dropped.charge.admitted = 0
                            dropped.checks = {}
                        self._release(dropped)
                        self.bump("copies_refused_either")
                        self.bump("refused_either_" + ("cut_through" if dropped.frame.cut_through else "stored"))
                    copies.remove(copy)
                    return copy
                if not copy.optional:
                    break
                skipped.append(copy)
        return None

    def _copy_ended(self, copy, cycle, cells):
        """A copy has left after its walker read this many cells of it.

        A cut-through copy that its walker ends while the writer is active is cut. The model takes the walker's
        finish, the cut request, to be raised by the copy's last beat, except for a walker that may be lone. That
        one raises its finish only once its last free has passed the allocator's free port, which the specification
        does not bound. A finish waits one cycle more for each removal of a running flush whose writer is active.
        The writer stops storing once this was its last copy.
        """
        frame = copy.frame
        if not (frame.cut_through and not frame.ended_copies):
            self._release(copy, cycle)
            return
        paid = any(charge.live for charge in frame.charges if charge is not copy.charge)
        removals = sum(1 for flush in self.flushing.values() for other in flush.copies + flush.opened
                       if other.frame.cut_through and not other.frame.ended_copies)
        self._cut(copy, cycle, cut_return_cycles(self.geometry, "walker") + removals, open_ended=not paid)

        # A lone walker's cut counts only the head page in U, as the walker frees the pages it read. It counts those
        # it left behind the link when the walk stops, and the writer end those stored after that. A refused copy
        # is cut short by admission and never lone.
        if not paid and copy.charge is not None and copy.refused_cell is None:
            entry = [math.inf, 0]
            frame.late_walk = {"before": max(cells + 1, frame.walk_before), "stored": copy.charge.cells,
                               "copy": copy, "entry": entry}
            self.accounts.late_after_walk[frame.number] = entry
            self._late_pages(frame)
        self._stop_writer(frame)

    def _late_pages(self, frame):
        # Pages past those the link reached, which may be stored after the walk stopped
        walk = frame.late_walk
        walk["entry"][1] = max(0, walk["stored"] - walk["before"])

    def walk_stopped_after(self, frame, pages):
        """The testbench saw this many pages of a frame stored before its walkers began, so before a walk stopped."""
        frame.walk_before = max(frame.walk_before, pages)
        if frame.late_walk is not None:
            frame.late_walk["before"] = max(frame.late_walk["before"], pages)
            self._late_pages(frame)
            self.version += 1

    def _release(self, copy, cycle=None):
        # A copy returns its charges once, when its last beat is taken or when it is known to be dropped
        if copy.charge is not None and copy.charge.live:
            ended = cycle if cycle is not None else self.now
            self.accounts.give_back(copy.charge, ended)
            self._update_pages(copy.frame, ended)
            self.version += 1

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

        # Copies with an open decision that never left were refused, and their charges go back now
        for queue in self.queues:
            for copies in queue.values():
                while copies:
                    dropped = copies.popleft()
                    self._release(dropped)
                    self.bump("copies_refused_either")
                    self.bump("refused_either_" + ("cut_through" if dropped.frame.cut_through else "stored"))
        # Traffic has drained, so every return that is due is back
        self.accounts.settle(self.clock() if self.clock is not None else self.now)
        accounts = self.accounts
        if not accounts.idle():
            queues = {queue: high for queue, high in enumerate(accounts.queue_high) if high}
            ports = {port: high for port, high in enumerate(accounts.ingress_high) if high}
            self.fail(f"charges left when idle: Q {queues}, I(p) {ports}, charged pages {accounts.pages_high}")
