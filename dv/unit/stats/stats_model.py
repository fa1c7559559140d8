# Statistics counter model

from bisect import bisect_left, bisect_right

# Visibility bound of the register map, in core cycles
VISIBLE_CYCLES = 512

# Per-queue words in map order, 8 bytes apart from 0x8000 + 0x80 x queue
QUEUE_WORDS = ("ADMIT_FRAMES", "ADMIT_CELLS", "DROP_CELLS", "DROP_THRESHOLD", "DROP_INGRESS_LIMIT",
               "DROP_BACKLOG", "DROP_RED", "DROP_COPY_POOL", "FLUSHED", "PEAK_DEPTH")
PEAK_WORD = QUEUE_WORDS.index("PEAK_DEPTH")

# Per-bank words in map order, 8 bytes apart from 0x4400 + 0x20 x bank
BANK_WORDS = ("CYCLES_ACTIVE", "CYCLES_LIGHT_SLEEP", "CYCLES_OFF", "CYCLES_WAKING")

# Per-link-bank words, 8 bytes apart from 0x4600 + 0x8 x bank
LINK_WORDS = ("CYCLES_LINK_LIGHT_SLEEP",)

# Drop reasons of the package, each counted in the word that follows DROP_THRESHOLD
REASONS = ("THRESHOLD", "INGRESS_LIMIT", "BACKLOG", "RED", "COPY_POOL", "FLUSH")
REASON_BASE = QUEUE_WORDS.index("DROP_THRESHOLD")

# Bank power states on the port
OFF, WAKING, AWAKE, DRAINING = range(4)

QUEUE_BLOCK = 0x8000
BANK_BLOCK = 0x4400
LINK_BLOCK = 0x4600


def queue_address(queue, word):
    return QUEUE_BLOCK + 0x80 * queue + 8 * word


def bank_address(bank, word):
    return BANK_BLOCK + 0x20 * bank + 8 * word


def link_address(bank, word):
    return LINK_BLOCK + 0x8 * bank + 8 * word


def bank_word(state, light):
    """Residency word of a bank in one cycle; a bank that is off or waking is never in light sleep."""
    if state == OFF:
        return BANK_WORDS.index("CYCLES_OFF")
    if state == WAKING:
        return BANK_WORDS.index("CYCLES_WAKING")
    if light:
        return BANK_WORDS.index("CYCLES_LIGHT_SLEEP")
    return BANK_WORDS.index("CYCLES_ACTIVE")


class EventCounter:
    """Running total of one additive counter, kept as the cycles where it changed."""

    def __init__(self, start):
        self.cycles = [start]
        self.totals = [0]
        self.clear_window = (start, start)

    def add(self, cycle, amount):
        if amount:
            self.cycles.append(cycle)
            self.totals.append(self.totals[-1] + amount)

    def total(self, cycle):
        index = bisect_right(self.cycles, cycle) - 1
        return self.totals[index] if index >= 0 else 0

    def held(self, value, first, last):
        """True if the running total equals value in some cycle from first to last."""
        index = bisect_left(self.totals, value)
        if index == len(self.totals) or self.totals[index] != value:
            return False
        ends = self.cycles[index + 1] - 1 if index + 1 < len(self.cycles) else None
        return self.cycles[index] <= last and (ends is None or ends >= first)

    def check(self, value, start, taken):
        """Check a read whose request was presented from cycle start and taken at cycle taken.

        The value counts every event up to some cycle of the read's window, less the events up to
        some cycle of the last clear's window, each window reaching back by the visibility bound.
        """
        clear_start, clear_taken = self.clear_window
        base_low = self.total(clear_start - VISIBLE_CYCLES)
        base_high = self.total(clear_taken)
        low = max(0, self.total(start - VISIBLE_CYCLES) - base_high)
        high = self.total(taken) - base_low
        if not low <= value <= high:
            return f"value {value} outside {low}..{high}"
        if base_low == base_high and not self.held(value + base_low, start - VISIBLE_CYCLES, taken):
            return f"value {value} is not a total the model held in the read's window"
        return None

    def expected(self):
        """Exact value once traffic has been quiet for the visibility bound and no clear raced it."""
        return self.totals[-1] - self.total(self.clear_window[0])


class PeakCounter:
    """Highest queue depth since the last clear or reset."""

    def __init__(self, start):
        self.cycles = [start]
        self.depths = [0]
        self.clear_window = (start, start)

    def depth(self, cycle, value):
        if value != self.depths[-1]:
            self.cycles.append(cycle)
            self.depths.append(value)

    def highest(self, first, last):
        if last < first:
            return 0
        index = max(0, bisect_right(self.cycles, first) - 1)
        best = 0
        while index < len(self.cycles) and self.cycles[index] <= last:
            best = max(best, self.depths[index])
            index += 1
        return best

    def check(self, value, start, taken):
        clear_start, clear_taken = self.clear_window
        low = self.highest(clear_taken + 1, start - 1)
        high = self.highest(clear_start, taken)
        if not low <= value <= high:
            return f"peak {value} outside {low}..{high}"
        return None


class StatsModel:
    """Counters of the Counters section of the interface specification."""

    def __init__(self, ports, classes, banks):
        self.ports = ports
        self.classes = classes
        self.queues = ports * classes
        self.banks = banks
        self.reset(0)

    def reset(self, cycle):
        self.queue_counters = [[EventCounter(cycle) for _ in range(len(QUEUE_WORDS) - 1)]
                               for _ in range(self.queues)]
        self.peaks = [PeakCounter(cycle) for _ in range(self.queues)]
        self.bank_counters = [[EventCounter(cycle) for _ in BANK_WORDS] for _ in range(self.banks)]
        self.link_counters = [[EventCounter(cycle) for _ in LINK_WORDS] for _ in range(self.banks)]

    def counter(self, key):
        kind, index, word = key
        if kind == "bank":
            return self.bank_counters[index][word]
        if kind == "link":
            return self.link_counters[index][word]
        if word == PEAK_WORD:
            return self.peaks[index]
        return self.queue_counters[index][word]

    def keys(self):
        keys = [("queue", q, w) for q in range(self.queues) for w in range(len(QUEUE_WORDS))]
        keys += [("bank", b, w) for b in range(self.banks) for w in range(len(BANK_WORDS))]
        keys += [("link", b, w) for b in range(self.banks) for w in range(len(LINK_WORDS))]
        return keys

    @staticmethod
    def address(key):
        kind, index, word = key
        if kind == "link":
            return link_address(index, word)
        return bank_address(index, word) if kind == "bank" else queue_address(index, word)

    def cell(self, cycle, port_map, class_id, last, copies, refused, reasons):
        """One admission decision: every copy of the frame's port map either takes the cell or not."""
        for port in range(self.ports):
            if not (port_map >> port) & 1:
                continue
            counters = self.queue_counters[port * self.classes + class_id]
            if (copies >> port) & 1:
                counters[QUEUE_WORDS.index("ADMIT_CELLS")].add(cycle, 1)
                if last:
                    counters[QUEUE_WORDS.index("ADMIT_FRAMES")].add(cycle, 1)
            else:
                counters[QUEUE_WORDS.index("DROP_CELLS")].add(cycle, 1)
            if (refused >> port) & 1:
                counters[REASON_BASE + reasons[port]].add(cycle, 1)

    def copy_pool_drop(self, cycle, queue):
        self.queue_counters[queue][QUEUE_WORDS.index("DROP_COPY_POOL")].add(cycle, 1)

    def flush(self, cycle, queue):
        self.queue_counters[queue][QUEUE_WORDS.index("FLUSHED")].add(cycle, 1)

    def depths(self, cycle, depths):
        for queue, value in enumerate(depths):
            self.peaks[queue].depth(cycle, value)

    def bank_cycle(self, cycle, states, light):
        for bank in range(self.banks):
            self.bank_counters[bank][bank_word(states[bank], light[bank])].add(cycle, 1)

    def link_cycle(self, cycle, light):
        for bank in range(self.banks):
            self.link_counters[bank][0].add(cycle, light[bank])

    def clear(self, key, start, taken):
        self.counter(key).clear_window = (start, taken)

    def check(self, key, value, start, taken):
        return self.counter(key).check(value, start, taken)
