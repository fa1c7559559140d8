# Page ownership, epochs, leak sweep and link error injection

from dataclasses import dataclass, field

# LINK_INJECT fields
INJECT_DOUBLE = 1 << 16
INJECT_NEXT_CHAIN = 1 << 17
INJECT_NEXT_PUSH = 1 << 18
INJECT_ARM = 1 << 31

# link_access_kind codes, as LINK_CAPTURE.KIND shows them
KIND_CHAIN_WRITE = 0
KIND_WALK_READ = 1
KIND_RECLAIM_READ = 2
KIND_LIST_PUSH = 3
KIND_LIST_POP = 4
KIND_NULL_WRITE = 5
KIND_SCRUB_READ = 6
KIND_SCRUB_WRITE = 7


class PageError(AssertionError):
    pass


@dataclass
class Injection:
    """One armed LINK_INJECT write and what the test expects of it."""

    target: str
    double: bool
    page: int = 0
    armed: int = 0
    fired: int | None = None
    corrupted: int | None = None

    def word(self):
        value = INJECT_ARM | (INJECT_DOUBLE if self.double else 0)
        if self.target == "chain":
            value |= INJECT_NEXT_CHAIN
        elif self.target == "push":
            value |= INJECT_NEXT_PUSH
        else:
            value |= self.page & 0xFFFF
        return value

    def describe(self):
        bits = "double-bit" if self.double else "single-bit"
        where = f"page 0x{self.page:x}" if self.target == "page" else f"next {self.target} write"
        return f"{bits} error on the {where}"


@dataclass
class BrokenFrame:
    """A frame whose chain holds an uncorrectable link at one of its pages."""

    pages: list
    broken: int
    copies: int
    epoch: int

    @property
    def lone(self):
        return self.copies == 1

    def leak_bounds(self):
        """Pages that must stay allocated after the frame is released, and those that may.

        The walker or reclaim holds no next pointer of the broken page, so every page after it stays for the sweep.
        The broken page itself is left by a lone walker, which frees only the pages whose data and next pointer it
        holds, while reclaim may or may not free it.
        """
        after = set(self.pages[self.broken + 1:])
        own = {self.pages[self.broken]} if self.broken > 0 else set()
        if self.lone:
            return after | own, after | own
        return after, after | own

    def uncorrectable_reads(self):
        # Each walker reads the broken link once, and reclaim once more when the frame is released whole
        return self.copies + (0 if self.lone else 1)


@dataclass
class Sweep:
    old_epoch: int
    start: int
    expected: set
    freed: set = field(default_factory=set)
    end: int | None = None
    blocked: bool = False


class PageLedger:
    """Pages allocated since the last core reset, who freed them, and what a leak sweep may free.

    The ledger takes the allocations and frees that the observation nets show. A test tells it which pages were
    left behind an uncorrectable link and in which epoch their frame started. A sweep that flips away from an epoch
    frees exactly the leaked pages of that epoch, and a page freed by a sweep source that is not one of them is an
    error, because it was still live or was never allocated since the reset (above its bank's bump pointer).
    """

    def __init__(self, geometry, log=None):
        self.geometry = geometry
        self.log = log
        self.index_w = (geometry.pages_per_bank - 1).bit_length()
        self.sweep_source = geometry.num_ports + 1
        self.errors = []
        self.reset()

    def reset(self):
        self.epoch = 0
        self.allocated = {}
        self.leaked = {}
        self.high_water = [0] * self.geometry.num_banks
        self.sweeps = []
        self.broken = []
        self.frees = {"walker": 0, "reclaim": 0, "sweep": 0}
        self.freed_by = {}

    def fail(self, message):
        self.errors.append(message)
        if self.log:
            self.log.error("pages: %s", message)
        raise PageError(message)

    def bank_of(self, page):
        return page >> self.index_w

    def index_of(self, page):
        return page & ((1 << self.index_w) - 1)

    def source_kind(self, source):
        if source < self.geometry.num_ports:
            return "walker"
        return "reclaim" if source == self.geometry.num_ports else "sweep"

    # Page events in the order of their edges
    def alloc(self, page, cycle):
        if page in self.allocated:
            self.fail(f"cycle {cycle}: page 0x{page:x} allocated again, held since cycle {self.allocated[page]}")
        self.allocated[page] = cycle
        bank = self.bank_of(page)
        self.high_water[bank] = max(self.high_water[bank], self.index_of(page) + 1)

    def free(self, page, source, cycle):
        kind = self.source_kind(source)
        self.frees[kind] += 1
        if page not in self.allocated:
            bank = self.bank_of(page)
            above = self.index_of(page) >= self.high_water[bank]
            where = " above every index allocated in its bank since the reset" if above else ""
            self.fail(f"cycle {cycle}: {kind} source {source} frees page 0x{page:x}, which is not allocated{where}")
        # The sweep may free through a source of its own or through reclaim's
        sweep = self.sweeps[-1] if self.sweeps and self.sweeps[-1].end is None else None
        if kind == "sweep" or (kind == "reclaim" and sweep is not None and page in sweep.expected
                               and page in self.leaked):
            self._sweep_free(page, cycle)
        elif page in self.leaked:
            self.fail(f"cycle {cycle}: {kind} source {source} frees page 0x{page:x}, left behind an uncorrectable "
                      f"link for the sweep")
        del self.allocated[page]
        self.freed_by[page] = kind

    def head_freed_by(self, frame):
        """Which kind of source freed the frame's head page."""
        return self.freed_by.get(frame.pages[0])

    # Frames broken by an uncorrectable link
    def break_frame(self, pages, broken, copies):
        frame = BrokenFrame(list(pages), broken, copies, self.epoch)
        self.broken.append(frame)
        return frame

    def settle(self, frame, cycle):
        """Once the frame is released, record its pages still allocated as leaked, within the bounds of the rules."""
        must, may = frame.leak_bounds()
        left = {page for page in frame.pages if page in self.allocated}
        if not must <= left:
            self.fail(f"cycle {cycle}: pages {_pages(must - left)} past the broken link were freed")
        if not left <= may:
            self.fail(f"cycle {cycle}: pages {_pages(left - may)} before the broken link are still allocated")
        for page in left:
            self.leaked[page] = frame.epoch
        return left

    def leaked_pages(self, epoch=None):
        return {page for page, mark in self.leaked.items() if epoch is None or mark == epoch}

    # Leak sweep
    def sweep_start(self, cycle):
        """A sweep flips the epoch and will free the leaked pages of the old one."""
        old = self.epoch
        self.epoch ^= 1
        sweep = Sweep(old, cycle, self.leaked_pages(old))
        self.sweeps.append(sweep)
        return sweep

    def _sweep_free(self, page, cycle):
        sweep = self.sweeps[-1] if self.sweeps else None
        if sweep is None or sweep.end is not None:
            self.fail(f"cycle {cycle}: sweep source frees page 0x{page:x} with no sweep running")
        if page not in sweep.expected:
            state = "leaked in the current epoch" if page in self.leaked else "live"
            self.fail(f"cycle {cycle}: sweep frees page 0x{page:x}, which is {state}")
        if page in sweep.freed:
            self.fail(f"cycle {cycle}: sweep frees page 0x{page:x} a second time, live again since its allocation at "
                      f"cycle {self.allocated[page]}")
        sweep.freed.add(page)
        del self.leaked[page]

    def sweep_end(self, cycle, blocked):
        sweep = self.sweeps[-1]
        sweep.end = cycle
        sweep.blocked = blocked
        if blocked:
            if sweep.freed:
                self.fail(f"a blocked sweep freed {len(sweep.freed)} pages")
            return sweep
        missing = sweep.expected - sweep.freed
        if missing:
            self.fail(f"sweep from cycle {sweep.start} to {cycle} left leaked pages {_pages(missing)}")
        return sweep


def _pages(pages):
    shown = ", ".join(f"0x{page:x}" for page in sorted(pages)[:12])
    return f"[{shown}{', ...' if len(pages) > 12 else ''}] ({len(pages)})"
