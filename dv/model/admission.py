# Admission settings, accounts and decisions

from collections import deque
from dataclasses import dataclass, field, replace
from enum import Enum

from .geometry import BEATS_PER_CELL, COMMIT_MARGIN, MAX_FRAME_LEN, NUM_CLASSES

SPEED_10G = 4
RED_COLORS = (2, 3)
YELLOW = 1
ALPHA_SHIFT_MIN = -6
ALPHA_SHIFT_MAX = 3

# Shared use in the compare is at most this many cycles old
SHARED_USE_DELAY = 8

# Cycles from a cell's last beat at the ingress port to its decision, which no port shows
DECISION_LAG = 32

# Enqueue backlog estimate, in copies
BACKLOG_SLACK = 16

# A commit that lowers neither the shared size nor a reservation applies within this many cycles
COMMIT_APPLY_CYCLES = 256


class Verdict(Enum):
    ADMIT = "admit"
    REFUSE = "refuse"
    EITHER = "either"


def combine(verdicts):
    verdicts = set(verdicts)
    if len(verdicts) == 1:
        return verdicts.pop()
    return Verdict.EITHER


@dataclass(frozen=True)
class ClassProfile:
    scheduled: bool = False
    overflow: bool = False
    green_shift: int = 0
    yellow_shift: int = -2

    def alpha(self, color):
        return 2.0 ** (self.yellow_shift if color == YELLOW else self.green_shift)


@dataclass
class Settings:
    max_length: list
    speed: list
    profiles: list
    shared_size: int
    ingress_limit: list
    reservation: list
    backlog_mark: int = 64

    @classmethod
    def reset_values(cls, geometry):
        ports = geometry.num_ports
        profiles = [ClassProfile() for _ in range(NUM_CLASSES - 2)]
        profiles += [ClassProfile(scheduled=True, overflow=True) for _ in range(2)]
        return cls(
            max_length=[MAX_FRAME_LEN] * ports,
            speed=[SPEED_10G] * ports,
            profiles=profiles,
            shared_size=geometry.num_pages - COMMIT_MARGIN,
            ingress_limit=[geometry.num_pages] * ports,
            reservation=[0] * geometry.num_queues,
        )

    def copy(self, **changes):
        fresh = replace(self, max_length=list(self.max_length), speed=list(self.speed), profiles=list(self.profiles),
                        ingress_limit=list(self.ingress_limit), reservation=list(self.reservation))
        for name, value in changes.items():
            setattr(fresh, name, value)
        return fresh

    def refusals(self, geometry):
        """Reasons that a commit of these settings is refused, as COMMIT_STATUS names them."""
        reasons = []
        if sum(self.reservation) + self.shared_size + COMMIT_MARGIN > geometry.num_pages:
            reasons.append("R_POOL")
        for queue, reserved in enumerate(self.reservation):
            if reserved and not self.profiles[queue % NUM_CLASSES].scheduled:
                reasons.append("R_RESERVE")
                break
        shifts = [shift for profile in self.profiles for shift in (profile.green_shift, profile.yellow_shift)]
        if any(not ALPHA_SHIFT_MIN <= shift <= ALPHA_SHIFT_MAX for shift in shifts):
            reasons.append("R_ALPHA")
        if any(length == 0 for length in self.max_length) or any(speed > SPEED_10G for speed in self.speed):
            reasons.append("R_PORT")
        return reasons


@dataclass(eq=False)
class Charge:
    """Charges a copy holds, as a low and a high count where an earlier decision was open."""

    queue: int
    src: int
    cells: int = 0
    sure: bool = True
    ingress_low: int = 0
    ingress_high: int = 0
    live: bool = True
    admitted: int | None = None
    ended: int | None = None
    shared_sure: int = 0
    floor: int = 0
    times: list = field(default_factory=list)

    def cells_by(self, cycle):
        return sum(1 for when in self.times if when <= cycle)


@dataclass(eq=False)
class Lingering:
    due: int
    queue: int
    src: int
    cells: int
    ingress: int


@dataclass
class Band:
    low: float
    high: float

    def below(self, limit_low, limit_high):
        """ADMIT when the value is below the limit for sure, REFUSE when it is not below for sure."""
        if self.high < limit_low:
            return Verdict.ADMIT
        if self.low >= limit_high:
            return Verdict.REFUSE
        return Verdict.EITHER


@dataclass
class Commit:
    old: Settings
    new: Settings
    cycle: int
    lowers: bool
    applied_cycle: int | None = None


@dataclass
class Recent:
    """Amounts added in the last cycles, summed over a sliding window, with those of one source left out on demand."""

    window: int
    events: deque = field(default_factory=deque)
    total: int = 0

    def add(self, cycle, amount, source=None):
        self.events.append((cycle, amount, source))
        self.total += amount

    def sum(self, cycle, without=None):
        while self.events and self.events[0][0] < cycle - self.window:
            self.total -= self.events.popleft()[1]
        if without is None:
            return self.total
        return sum(amount for _, amount, source in self.events if source != without)


class Accounts:
    """Q, I(p), charged pages and U, each as a band that holds the design's value."""

    def __init__(self, geometry):
        self.geometry = geometry
        queues = geometry.num_queues
        ports = geometry.num_ports
        self.queue_low = [0] * queues
        self.queue_high = [0] * queues
        self.open = [set() for _ in range(queues)]
        self.open_from = [set() for _ in range(ports)]
        self.live_in = [set() for _ in range(queues)]
        self.live_from = [set() for _ in range(ports)]
        self.ingress_low = [0] * ports
        self.ingress_high = [0] * ports
        self.pages_low = 0
        self.pages_high = 0
        self.recent_queue = [Recent(DECISION_LAG) for _ in range(queues)]
        self.ingress_by_port = [[0] * ports for _ in range(ports)]
        self.recent_all = Recent(DECISION_LAG)
        self.recent_refusals = Recent(DECISION_LAG)
        self.recent_queue_refusals = [Recent(DECISION_LAG) for _ in range(queues)]
        self.history = deque()
        self.unpaid_log = deque()
        self.unpaid_open = {}
        self.late_after_walk = {}
        self.allocated = None
        self.returns = 0
        self.lingering = []

    # Charges of one copy
    def charge(self, charge, cycle, shared_low, shared_high, sure):
        if not charge.live:
            raise AssertionError(f"cell charged to queue {charge.queue} after its copy returned its charges")
        if charge.sure and not sure:
            self._unsure(charge)
        if charge.cells == 0:
            self.live_in[charge.queue].add(charge)
            self.live_from[charge.src].add(charge)
        charge.cells += 1
        charge.times.append(cycle)
        charge.ingress_high += shared_high
        charge.shared_sure += shared_low
        self.queue_high[charge.queue] += 1
        self.ingress_high[charge.src] += shared_high
        if charge.sure:
            charge.ingress_low += shared_low
            self.queue_low[charge.queue] += 1
            self.ingress_low[charge.src] += shared_low
        self.ingress_by_port[charge.src][charge.queue // NUM_CLASSES] += shared_high
        self.recent_queue[charge.queue].add(cycle, 1, charge.src)
        self.recent_all.add(cycle, 1)

    def _unsure(self, charge, floor=0):
        self.open[charge.queue].add(charge)
        self.open_from[charge.src].add(charge)
        self.queue_low[charge.queue] -= charge.cells - floor
        self.ingress_low[charge.src] -= charge.ingress_low
        charge.ingress_low = 0
        charge.floor = floor
        charge.sure = False

    def unsure(self, charge, floor=0):
        """Open a sure charge above the given number of cells, which stay in the low bound of Q."""
        if charge.live and charge.sure:
            self._unsure(charge, min(floor, charge.cells))

    def give_back(self, charge, cycle, early=False):
        # Each copy returns its charges once, whatever Q and R are by then
        if not charge.live:
            raise AssertionError(f"charges of queue {charge.queue} returned twice")
        charge.live = False
        charge.ended = cycle
        self.open[charge.queue].discard(charge)
        self.open_from[charge.src].discard(charge)
        self.live_in[charge.queue].discard(charge)
        self.live_from[charge.src].discard(charge)
        self.returns += 1
        self.queue_high[charge.queue] -= charge.cells
        self.ingress_high[charge.src] -= charge.ingress_high
        self.ingress_by_port[charge.src][charge.queue // NUM_CLASSES] -= charge.ingress_high
        if charge.sure:
            self.queue_low[charge.queue] -= charge.cells
            self.ingress_low[charge.src] -= charge.ingress_low
        else:
            self.queue_low[charge.queue] -= charge.floor
        if early:
            # The model returns these when it sees the refused cell, the design when it decides it
            self.recent_refusals.add(cycle, charge.cells)
            self.recent_queue_refusals[charge.queue].add(cycle, charge.cells)

    def cut(self, charge, cycle, due):
        """Return the charges of a cut copy, which leave the low bounds at once and the high bounds by the due
        cycle."""
        self.give_back(charge, cycle)
        return self.linger(charge.queue, charge.src, charge.cells, charge.ingress_high, due)

    def linger(self, queue, src, cells, ingress, due):
        """Charges in the high bounds only, until they are due back."""
        entry = Lingering(due, queue, src, cells, ingress)
        self.queue_high[queue] += cells
        self.ingress_high[src] += ingress
        self.lingering.append(entry)
        return entry

    def settle(self, cycle):
        """Drop from the high bounds the returns that are due by a cycle."""
        if not self.lingering:
            return
        kept = []
        for entry in self.lingering:
            if entry.due > cycle:
                kept.append(entry)
                continue
            self.queue_high[entry.queue] -= entry.cells
            self.ingress_high[entry.src] -= entry.ingress
        self.lingering = kept

    # Pages charged to at least one queue, per frame the longest charge of its live copies
    def set_frame_pages(self, frame, low, high, ended=None):
        """Set a frame's charged pages, and return the record of the pages that lost their last paying copy, whose
        end a caller may move later."""
        # Pages that lose their last paying copy may stay out of U for a while
        entry = None
        if ended is not None and high < frame.pages_high:
            entry = [ended, frame.pages_high - high]
            self.unpaid_log.append(entry)
        self.pages_low += low - frame.pages_low
        self.pages_high += high - frame.pages_high
        frame.pages_low = low
        frame.pages_high = high
        return entry

    def idle(self):
        return not any(self.queue_high) and not any(self.ingress_high) and not self.pages_high

    def unpaid(self, cycle, window=None):
        """Pages whose last paying copy ended within the window before a cycle, which U need not count yet. The
        window is the released-frame bound unless given."""
        gap = self.geometry.released_gap
        window = gap if window is None else window
        oldest = cycle - gap - DECISION_LAG - SHARED_USE_DELAY
        log = self.unpaid_log
        while log and log[0][0] < oldest:
            log.popleft()
        for key in [key for key, (ended, _) in self.unpaid_open.items() if ended < oldest]:
            del self.unpaid_open[key]
        for key in [key for key, (ended, _) in self.late_after_walk.items() if ended < oldest]:
            del self.late_after_walk[key]
        entries = list(log) + list(self.unpaid_open.values()) + list(self.late_after_walk.values())
        return sum(pages for ended, pages in entries if ended >= cycle - window)

    def late_pages(self, cycle):
        """Pages that a frame's writer may have stored after its lone walker stopped at a broken link, which count
        in U only from the writer end."""
        gap = self.geometry.released_gap
        return sum(pages for ended, pages in self.late_after_walk.values() if ended >= cycle - gap)

    def may_end_unpaid(self, key, ended, pages):
        """Pages that an open decision may leave unpaid, the latest such decision of a frame replacing the earlier."""
        self.unpaid_open[key] = (ended, pages)

    def uncharged(self, cycle, sending=0):
        """UNCHARGED_PAGES at a cycle. Lone walkers may have freed up to the sending cells of their copies."""
        allocated = self.allocated()
        late = self.recent_all.sum(cycle)
        return Band(max(0, allocated - self.pages_high - self.unpaid(cycle)),
                    max(0, allocated - self.pages_low + late + sending))

    # Shared use
    def shared_use(self, reservation, cycle):
        shared_low = 0
        shared_high = 0
        reserved_high = 0
        for queue, reserved in enumerate(reservation):
            shared_low += max(0, self.queue_low[queue] - reserved)
            shared_high += max(0, self.queue_high[queue] - reserved)
            reserved_high += min(self.queue_high[queue], reserved)
        if self.allocated is None:
            return Band(shared_low, shared_high)
        allocated = self.allocated()
        late = self.recent_all.sum(cycle)
        unpaid = self.unpaid(cycle)
        uncharged = Band(max(0, allocated - self.pages_high - unpaid),
                         max(0, allocated - self.pages_low + late))

        # Every allocated page not in a reserved part counts in U, whatever the open decisions were, once it is paid
        # for or its last paying copy ended long enough ago
        low = max(shared_low + uncharged.low, allocated - reserved_high - unpaid)
        return Band(low, max(low, shared_high + uncharged.high))

    def record(self, cycle, reservation):
        band = self.shared_use(reservation, cycle)
        self.history.append((cycle, band.low, band.high))
        while self.history and self.history[0][0] < cycle - DECISION_LAG - SHARED_USE_DELAY:
            self.history.popleft()
        return band

    def shared_use_band(self, cycle, reservation, in_flight, growth, senders):
        """U as the compare can see it, from SHARED_USE_DELAY cycles before the cell was taken to DECISION_LAG after.

        Pages can be freed in that time by the walkers of the ports that are sending, one a cell, and by reclaim,
        one a cycle while uncharged pages are left.
        """
        self.record(cycle, reservation)
        low = min(entry[1] for entry in self.history)
        high = max(entry[2] for entry in self.history)
        spread = DECISION_LAG + SHARED_USE_DELAY
        uncharged = self.uncharged_high(cycle)
        frees = senders * (spread // BEATS_PER_CELL + 2) + min(spread, uncharged)

        # Pages unpaid since the oldest value that the compare can see may have been outside U at that time
        earlier = self.unpaid(cycle, self.geometry.released_gap + spread) - self.unpaid(cycle)
        return Band(max(0, low - in_flight - frees - earlier), high + growth + self.recent_refusals.sum(cycle))

    def uncharged_high(self, cycle):
        if self.allocated is None:
            return 0
        return max(0, self.allocated() - self.pages_low + self.recent_all.sum(cycle))

    def queue_band(self, queue, cycle, src, in_flight, returns, growth):
        """Q as the decision can see it. Cells of other ports charged here may not be decided there yet, copies
        being sent or granted soon may end before the decision, and cells seen later may be decided earlier."""
        low = self.queue_low[queue] - self.recent_queue[queue].sum(cycle, without=src) - in_flight - returns
        high = self.queue_high[queue] + growth + self.recent_queue_refusals[queue].sum(cycle)
        return Band(low, high)

    def ingress_band(self, port, in_flight, returns, same_cell):
        # Only the port's own cells, decided in order, add to I(p). Copies of one cell may each see I(p) before or
        # after the charges of the others.
        return Band(max(0, self.ingress_low[port] - in_flight - returns - same_cell), self.ingress_high[port])


class SettingsTimeline:
    """Active settings, and the sets that a cell can be decided under while a commit is on its way."""

    def __init__(self, settings):
        self.active = settings
        self.commit = None

    def candidates(self, cycle, pending_over=None):
        commit = self.commit
        if commit is None:
            return [self.active]
        if commit.applied_cycle is not None and cycle >= commit.applied_cycle:
            self.active = commit.new
            self.commit = None
            return [self.active]
        if not commit.lowers:
            if cycle > commit.cycle + COMMIT_APPLY_CYCLES + DECISION_LAG:
                self.active = commit.new
                self.commit = None
                return [self.active]
            return [commit.old, commit.new]

        # A pending commit admits under the smaller pool and each queue's smaller reservation until it applies
        held = commit.old.copy(shared_size=min(commit.old.shared_size, commit.new.shared_size),
                               reservation=[min(old, new) for old, new in zip(commit.old.reservation,
                                                                              commit.new.reservation)])
        if pending_over is not None and pending_over(commit.new):
            return [commit.old, held] if cycle <= commit.cycle + DECISION_LAG else [held]
        return [commit.old, held, commit.new]

    def start(self, settings, cycle):
        if self.commit is not None:
            raise AssertionError("commit while another is busy or pending")
        lowers = settings.shared_size < self.active.shared_size or any(
            new < old for new, old in zip(settings.reservation, self.active.reservation))
        self.commit = Commit(self.active, settings, cycle, lowers)

    def applied(self, cycle):
        if self.commit is not None:
            self.commit.applied_cycle = cycle

    def cancel(self):
        self.commit = None

    def all(self):
        return [self.active] if self.commit is None else [self.commit.old, self.commit.new]
