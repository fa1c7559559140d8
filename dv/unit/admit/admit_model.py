# Admission reference model

from collections import deque
from dataclasses import dataclass, field

DROP_THRESHOLD = 0
DROP_INGRESS_LIMIT = 1
DROP_BACKLOG = 2
DROP_RED = 3

COMMIT_MARGIN = 512
SETTING_MAX = 0xFFFF

# Decisions may use any shared use seen in this many past cycles
USE_WINDOW = 8


@dataclass
class Profile:
    scheduled: bool = False
    overflow: bool = False
    green: int = 0
    yellow: int = -2


@dataclass
class Settings:
    profiles: list
    shared_size: int
    ingress_limit: list
    reservation: list

    def copy(self):
        return Settings(
            [Profile(**vars(profile)) for profile in self.profiles],
            self.shared_size,
            list(self.ingress_limit),
            list(self.reservation),
        )


def reset_settings(ports, classes, pages):
    profiles = [Profile(scheduled=c >= classes - 2, overflow=c >= classes - 2) for c in range(classes)]
    return Settings(profiles, pages - COMMIT_MARGIN, [pages] * ports, [0] * (ports * classes))


@dataclass
class Cell:
    port: int
    first: bool
    last: bool
    port_map: int
    klass: int
    color: int
    cut_through: bool = False
    discard: bool = False


@dataclass
class Copy:
    queue: int
    cells: int = 0
    ingress_cells: int = 0


@dataclass
class Frame:
    klass: int
    yellow: bool
    cut_through: bool
    copies: dict = field(default_factory=dict)


@dataclass
class Charge:
    queue: int
    src_port: int
    cells: int
    ingress_cells: int


def scale(headroom, shift):
    return headroom << shift if shift >= 0 else headroom >> -shift


class AdmitModel:
    """Accounts and decisions as the specification states them, one call per clock edge."""

    def __init__(self, ports, classes, pages):
        self.ports = ports
        self.classes = classes
        self.queues = ports * classes
        self.pages = pages
        self.reset()

    def reset(self):
        self.depth = [0] * self.queues
        self.ingress = [0] * self.ports
        self.uncharged = 0
        self.frames = {}
        self.use_history = deque([0] * (USE_WINDOW + 1), maxlen=USE_WINDOW + 1)
        self.reserved_history = deque([0] * (USE_WINDOW + 1), maxlen=USE_WINDOW + 1)
        self.pending_returns = []

    def queue_of(self, port, klass):
        return port * self.classes + klass

    # Sums over the queues
    def shared_use(self, settings):
        used = sum(max(depth - reserve, 0) for depth, reserve in zip(self.depth, settings.reservation))
        return used + self.uncharged

    def reserved_use(self, settings):
        return sum(min(depth, reserve) for depth, reserve in zip(self.depth, settings.reservation))

    def unused_reserved(self, settings):
        total = 0
        for queue, (depth, reserve) in enumerate(zip(self.depth, settings.reservation)):
            if settings.profiles[queue % self.classes].scheduled:
                total += reserve - min(depth, reserve)
        return total

    # One copy under one value of U
    def judge(self, settings, shared_limit, backlog, cell, frame_klass, yellow, queue, use):
        profile = settings.profiles[frame_klass]
        depth = self.depth[queue]
        if cell.first and cell.color >= 2:
            return False, DROP_RED
        if profile.scheduled and depth < settings.reservation[queue]:
            return True, None
        if cell.first and backlog and not profile.scheduled:
            return False, DROP_BACKLOG
        if profile.scheduled and not profile.overflow:
            return False, DROP_THRESHOLD
        shift = profile.yellow if yellow else profile.green
        if depth >= scale(max(shared_limit - use, 0), shift):
            return False, DROP_THRESHOLD
        if self.ingress[cell.port] >= settings.ingress_limit[cell.port]:
            return False, DROP_INGRESS_LIMIT
        return True, None

    def options(self, settings, shared_limit, backlog, cell):
        """Acceptable (taken, reason) outcomes of each surviving copy, over the recent shared use."""
        frame = self.frames.get(cell.port)
        if cell.first:
            frame = Frame(cell.klass, cell.color == 1, cell.cut_through)
            copies = [port for port in range(self.ports) if cell.port_map >> port & 1]
        else:
            copies = [port for port in (frame.copies if frame else {}) if cell.port_map >> port & 1]
        uses = list(self.use_history)[-USE_WINDOW:]
        result = {}
        if cell.discard:
            return frame, {copy: {(False, None)} for copy in copies}
        for copy in copies:
            queue = self.queue_of(copy, frame.klass)
            result[copy] = {
                self.judge(settings, shared_limit, backlog, cell, frame.klass, frame.yellow, queue, use)
                for use in uses
            }
        return frame, result

    def step(self, settings, latest, shared_limit, backlog, cell, chosen, returns, uncharged_add, uncharged_free):
        """Advance one edge. The cell is decided under settings, and latest are the settings driven
        for the next cell. chosen maps copy to taken. Returns the charges that copies hand to walkers,
        the charges the unit returned itself, and the ingress cells reported per copy."""
        ended = []
        refunded = []
        reported = {}

        if cell is not None:
            frame, _ = self.options(settings, shared_limit, backlog, cell)
            if cell.first:
                self.frames[cell.port] = frame
                for copy in chosen:
                    frame.copies[copy] = Copy(self.queue_of(copy, frame.klass))
            charged = 0
            for copy, taken in chosen.items():
                record = frame.copies[copy]
                if cell.discard:
                    continue
                if taken:
                    shared = self.depth[record.queue] >= settings.reservation[record.queue]
                    self.depth[record.queue] += 1
                    record.cells += 1
                    if shared:
                        record.ingress_cells += 1
                        charged += 1
                reported[copy] = record.ingress_cells
            self.ingress[cell.port] += charged

            # Copies that end at this cell
            for copy, taken in chosen.items():
                record = frame.copies[copy]
                reported.setdefault(copy, record.ingress_cells)
                charge = Charge(record.queue, cell.port, record.cells, record.ingress_cells)
                if cell.discard or not taken:
                    del frame.copies[copy]
                    if frame.cut_through:
                        ended.append((copy, charge))
                    else:
                        self.depth[record.queue] -= record.cells
                        self.ingress[cell.port] -= record.ingress_cells
                        refunded.append((copy, charge))
                elif cell.last:
                    ended.append((copy, charge))
            if cell.last or cell.discard:
                self.frames.pop(cell.port, None)

        # Returns seen one edge ago reach the accounts now, after the cell was judged on the old values
        for charge in self.pending_returns:
            self.depth[charge.queue] -= charge.cells
            self.ingress[charge.src_port] -= charge.ingress_cells
            assert self.depth[charge.queue] >= 0, f"queue {charge.queue} returned below zero"
            assert self.ingress[charge.src_port] >= 0, f"port {charge.src_port} ingress returned below zero"
        self.pending_returns = list(returns)

        # Pages charged to nobody
        if uncharged_add is not None:
            self.uncharged += uncharged_add
        if uncharged_free:
            self.uncharged -= 1
            assert self.uncharged >= 0, "uncharged page freed with none counted"

        self.use_history.append(self.shared_use(latest))
        self.reserved_history.append(self.reserved_use(latest))
        return ended, refunded, reported


def share_target(shift, congested, shared_size):
    alpha = 2.0**shift
    return alpha * shared_size / (1 + congested * alpha)
