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

# Edges from a walker or flush return to its subtraction from the accounts
RETURN_LATENCY = 2

# Edges from a cut taken at admission to its return and to the count of pages it leaves uncharged
CUT_LATENCY = 3

FRAME_TAG_BITS = 3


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
    tag: int = 0
    copies: dict = field(default_factory=dict)
    held: dict = field(default_factory=dict)
    cut: dict = field(default_factory=dict)
    paying: set = field(default_factory=set)
    returned: set = field(default_factory=set)
    stored: int = 0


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
        self.tags = [0] * self.ports
        self.pending_cuts = [0] * self.ports
        self.use_history = deque([0] * (USE_WINDOW + 1), maxlen=USE_WINDOW + 1)
        self.reserved_history = deque([0] * (USE_WINDOW + 1), maxlen=USE_WINDOW + 1)
        self.pending_returns = [[] for _ in range(RETURN_LATENCY)]
        self.cut_line = deque([([], 0)] * CUT_LATENCY)
        self.cut_returns = 0
        self.cut_orphans = 0
        self.edges = 0
        # Pages of frames left with no paying copy, which their writer end takes out of the count,
        # with the first edge at which a writer end may come
        self.writer_ends = deque()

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

    def cut_now(self, cell):
        """Copies that a pending cut removes at this cell."""
        frame = self.frames.get(cell.port)
        if cell.first or frame is None or not frame.cut_through:
            return set()
        pending = self.pending_cuts[cell.port]
        return {copy for copy in list(frame.copies) + list(frame.held) if pending >> copy & 1}

    def options(self, settings, shared_limit, backlog, cell):
        """Acceptable (taken, reason) outcomes of each surviving copy, over the recent shared use."""
        frame = self.frames.get(cell.port)
        if cell.first:
            frame = Frame(cell.klass, cell.color == 1, cell.cut_through, (self.tags[cell.port] + 1) % (1 << FRAME_TAG_BITS))
            copies = [port for port in range(self.ports) if cell.port_map >> port & 1]
        else:
            cut = self.cut_now(cell)
            copies = [port for port in (frame.copies if frame else {}) if cell.port_map >> port & 1 and port not in cut]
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

    def step(self, settings, latest, shared_limit, backlog, cell, chosen, returns, uncharged_add, uncharged_free,
             cuts=(), uncharged_end=0):
        """Advance one edge. The cell is decided under settings, and latest are the settings driven
        for the next cell. chosen maps copy to taken. cuts holds (source, destination, tag) of cut-through
        copies to cut. Returns the charges that copies hand to walkers, the charges the unit returned
        itself, the ingress cells reported per copy and the copies cut at this cell."""
        ended = []
        refunded = []
        reported = {}
        # A cut is checked against the copies as they were before this edge
        before = {}
        for src, _, _ in cuts:
            frame = self.frames.get(src)
            before[src] = (frame, set(frame.copies) | set(frame.held) if frame else set())

        cut = set()
        self.stored = False
        self.held_now = set()
        if cell is not None:
            frame, _ = self.options(settings, shared_limit, backlog, cell)
            if cell.first:
                self.frames[cell.port] = frame
                self.tags[cell.port] = frame.tag
                for copy in chosen:
                    frame.copies[copy] = Copy(self.queue_of(copy, frame.klass))
                frame.paying = {copy for copy, taken in chosen.items() if taken}
            if not cell.discard and any(chosen.values()):
                frame.stored += 1
            cut = self.cut_now(cell)
            self.pending_cuts[cell.port] = 0

            # Copies cut here are charged no more, and wait for the frame's end
            for copy in cut:
                record = frame.copies.pop(copy, None) or frame.held.pop(copy)
                frame.cut[copy] = record
                reported[copy] = record.ingress_cells

            # A cut-through copy refused after its first cell stays queued, and is charged like an
            # admitted copy for that cell and every later one that the writer stores. The writer
            # stores a later cell only when some copy takes it.
            charges = []
            stored = not cell.discard and any(chosen.values())
            if not cell.discard:
                for copy, taken in chosen.items():
                    if taken:
                        charges.append(frame.copies[copy])
                    elif frame.cut_through and not cell.first:
                        frame.held[copy] = frame.copies.pop(copy)
                if stored:
                    charges += list(frame.held.values())

            # Charge against the accounts before the cell
            shared = [self.depth[record.queue] >= settings.reservation[record.queue] for record in charges]
            charged = 0
            for record, above in zip(charges, shared):
                self.depth[record.queue] += 1
                record.cells += 1
                if above:
                    record.ingress_cells += 1
                    charged += 1
            self.ingress[cell.port] += charged
            self.stored = bool(charges)
            self.held_now = set(frame.held) if stored else set()
            for copy in chosen:
                record = frame.copies.get(copy) or frame.held[copy]
                reported[copy] = record.ingress_cells
            for copy, record in frame.held.items():
                reported[copy] = record.ingress_cells

            # Copies that end at this cell
            for copy, taken in chosen.items():
                record = frame.copies.get(copy)
                if record is None or (taken and not cell.discard):
                    continue
                del frame.copies[copy]
                charge = Charge(record.queue, cell.port, record.cells, record.ingress_cells)
                if frame.cut_through:
                    ended.append((copy, record, frame))
                else:
                    self.depth[record.queue] -= record.cells
                    self.ingress[cell.port] -= record.ingress_cells
                    refunded.append((copy, charge))
            if cell.last or cell.discard:
                for copy, record in list(frame.copies.items()) + list(frame.held.items()) + list(frame.cut.items()):
                    ended.append((copy, record, frame))
                self.frames.pop(cell.port, None)
                if getattr(frame, "orphan_pages", 0):
                    self.writer_ends.append((frame.orphan_edge, frame.orphan_pages))

        # Cuts take effect from the next cell of their frame, and return at once every charge of their
        # copy, also of a cell decided in their own cycle, so that its frame's end returns none for it.
        # The last copy that paid for its frame leaves the frame's stored pages uncharged.
        cut_returns = []
        cut_pages = 0
        for src, dest, tag in cuts:
            frame, queued = before[src]
            if frame is None or frame.tag != tag or (cell is not None and cell.port == src and cell.first):
                continue
            if dest not in queued:
                continue
            assert dest not in frame.returned, f"copy {src} to {dest} cut twice"
            if self.frames.get(src) is frame:
                self.pending_cuts[src] |= 1 << dest
            # A copy that ended at a cell of this edge, such as a discard, still takes its cut
            ended_here = {copy: record for copy, record, ended_frame in ended if ended_frame is frame}
            record = frame.copies.get(dest) or frame.held.get(dest) or frame.cut.get(dest) or ended_here[dest]
            cut_returns.append(Charge(record.queue, src, record.cells, record.ingress_cells))
            frame.returned.add(dest)
            frame.paying.discard(dest)
            self.cut_returns += 1
            if not frame.paying:
                cut_pages += frame.stored
                frame.orphan_pages = frame.stored
                frame.orphan_edge = self.edges + CUT_LATENCY
                self.cut_orphans += 1
                if self.frames.get(src) is not frame:
                    self.writer_ends.append((frame.orphan_edge, frame.stored))
        ended = [(copy, self.final_charge(frame, copy, record, cell.port)) for copy, record, frame in ended]

        # Cut returns and the pages they leave uncharged reach the unit CUT_LATENCY edges after the cut
        due_returns, due_pages = self.cut_line.popleft()
        self.cut_line.append((cut_returns, cut_pages))
        for charge in due_returns:
            self.depth[charge.queue] -= charge.cells
            self.ingress[charge.src_port] -= charge.ingress_cells
            assert self.depth[charge.queue] >= 0, f"queue {charge.queue} returned below zero at a cut"
            assert self.ingress[charge.src_port] >= 0, f"port {charge.src_port} ingress below zero at a cut"
        self.uncharged += due_pages

        # Returns reach the accounts RETURN_LATENCY edges after they were seen, after the cell was judged
        for charge in self.pending_returns.pop(0):
            self.depth[charge.queue] -= charge.cells
            self.ingress[charge.src_port] -= charge.ingress_cells
            assert self.depth[charge.queue] >= 0, f"queue {charge.queue} returned below zero"
            assert self.ingress[charge.src_port] >= 0, f"port {charge.src_port} ingress returned below zero"
        self.pending_returns.append(list(returns))

        # Pages charged to nobody
        if uncharged_add is not None:
            self.uncharged += uncharged_add
        if uncharged_free:
            self.uncharged -= 1
            assert self.uncharged >= 0, "uncharged page freed with none counted"
        self.uncharged -= uncharged_end
        assert self.uncharged >= 0, "more pages of cut frames taken out than counted"

        self.use_history.append(self.shared_use(latest))
        self.reserved_history.append(self.reserved_use(latest))
        self.edges += 1
        return ended, refunded, reported, cut


    def final_charge(self, frame, copy, record, port):
        """What a copy hands back at its end: nothing if its charges came back at a cut."""
        if frame is not None and copy in frame.returned:
            return Charge(record.queue, port, 0, 0)
        return Charge(record.queue, port, record.cells, record.ingress_cells)


def share_target(shift, congested, shared_size):
    alpha = 2.0**shift
    return alpha * shared_size / (1 + congested * alpha)
