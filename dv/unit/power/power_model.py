# Bank power policy model

from dataclasses import dataclass, fields

# Cycles from a free count to the decision that uses it: group sum, total and compare
SUM_STAGES = 3
MIN_AWAKE_FLOOR = 2

OFF, WAKING, AWAKE, DRAINING = range(4)


@dataclass
class Settings:
    """Power settings in the order of power_settings_t, first field in the most significant bits."""

    min_awake: int
    wake_mark: int
    drain_mark: int
    dwell: int
    wake_latency: int
    pressure_limit: int
    pressure_window: int

    WIDTHS = {
        "min_awake": 5,
        "wake_mark": 16,
        "drain_mark": 16,
        "dwell": 24,
        "wake_latency": 16,
        "pressure_limit": 16,
        "pressure_window": 16,
    }

    @classmethod
    def reset(cls, pages_per_bank):
        return cls(2, 0x100, pages_per_bank // 2, 0x1000, 0x80, 0x10, 0x100)

    def pack(self):
        word = 0
        for item in fields(self):
            width = self.WIDTHS[item.name]
            value = getattr(self, item.name)
            assert 0 <= value < (1 << width), f"{item.name} {value} does not fit {width} bits"
            word = (word << width) | value
        return word

    @staticmethod
    def lowest_wake_mark(wake_latency):
        """Smallest mark that covers 0.83 cells a cycle over the wake latency plus the pipeline."""
        return -(-83 * (wake_latency + 32) // 100)

    def problems(self, banks):
        found = []
        if not MIN_AWAKE_FLOOR <= self.min_awake <= banks:
            found.append("min_awake")
        if self.drain_mark <= self.wake_mark:
            found.append("drain_mark")
        if self.pressure_window < self.pressure_limit:
            found.append("pressure_window")
        if self.wake_mark < self.lowest_wake_mark(self.wake_latency):
            found.append("wake_mark")
        return found


class PowerModel:
    """Cycle model of the bank power manager, stepped once per rising edge."""

    def __init__(self, banks, pages_per_bank):
        self.banks = banks
        self.pages_per_bank = pages_per_bank
        self.events = []
        self.cycle = 0

    def min_awake(self, settings):
        return min(max(settings.min_awake, MIN_AWAKE_FLOOR), self.banks)

    def reset(self, settings):
        self.count = self.min_awake(settings)
        self.waking = False
        self.draining = False
        self.drain_start = 0
        self.timer = 0
        self.restart = 0
        self.settle = SUM_STAGES
        self.group = None
        self.total = None
        self.below_wake = False
        self.above_drain = False
        self.window_position = 0
        self.pressure = 0
        self.pending = False
        self.request = False
        self.dwell = 0

    # Bank vectors as the RTL exports them
    def awake_mask(self):
        return (1 << self.count) - 1

    def draining_mask(self):
        return (1 << (self.count - 1)) if self.draining else 0

    def waking_mask(self):
        return (1 << self.count) if self.waking else 0

    def shutdown_mask(self):
        return ((1 << self.banks) - 1) & ~(self.awake_mask() | self.waking_mask())

    def states(self):
        result = []
        for bank in range(self.banks):
            if self.draining and bank == self.count - 1:
                result.append(DRAINING)
            elif bank < self.count:
                result.append(AWAKE)
            elif self.waking and bank == self.count:
                result.append(WAKING)
            else:
                result.append(OFF)
        return result

    def outputs(self):
        return {
            "awake": self.awake_mask(),
            "draining": self.draining_mask(),
            "waking": self.waking_mask(),
            "shutdown": self.shutdown_mask(),
            "restart": self.restart,
            "count": self.count,
            "states": self.states(),
        }

    def allocation_banks(self):
        return [b for b in range(self.count) if not (self.draining and b == self.count - 1)]

    def step(self, free, busy, wait, request, settings):
        """Advance one edge on this cycle's inputs: free counts and busy flags per bank."""
        self.cycle += 1
        minimum = self.min_awake(settings)
        sums_valid = self.settle == 0
        quarter = settings.pressure_limit >> 2
        window_end = self.window_position + 1 >= settings.pressure_window
        hit = self.pressure > settings.pressure_limit or (self.pressure == settings.pressure_limit and wait)
        quiet = self.pressure < quarter or (self.pressure == quarter and not wait)

        # Wake causes
        floor = self.count < minimum or (self.draining and self.count <= minimum)
        low = sums_valid and self.below_wake
        asked = sums_valid and self.request
        wake_cause = floor or low or asked or self.pending
        undrain = wake_cause and self.draining
        wake_start = wake_cause and not self.waking and not self.draining and self.count < self.banks
        wake_complete = self.waking and self.timer == 0

        # Drain and shutdown
        drain_hold = (
            sums_valid
            and self.above_drain
            and quiet
            and self.count > minimum
            and not self.waking
            and not self.draining
            and not wake_cause
        )
        drain_start = drain_hold and self.dwell >= settings.dwell
        top = self.count - 1
        bank_off = (
            self.draining and free[top] == self.pages_per_bank and not busy[top] and not wake_cause
        )
        change = wake_start or wake_complete or undrain or drain_start or bank_off

        # Sums of this cycle, on the masks of this cycle
        allocation = sum(free[b] for b in self.allocation_banks())
        below = sum(free[b] for b in range(self.count - 1))
        if self.total is not None:
            self.below_wake = self.total[0] < settings.wake_mark
            self.above_drain = self.total[1] > settings.drain_mark
        self.total = self.group
        self.group = (allocation, below)

        # Causes for the record
        if wake_start or undrain:
            causes = [name for name, on in (("floor", floor), ("low", low), ("request", asked),
                                            ("pressure", self.pending)) if on]
            self.events.append((self.cycle, "undrain" if undrain else "wake", self.count, causes))
        # The drain start is announced in its own cycle, ahead of the draining flag
        self.drain_start = (1 << top) if drain_start else 0
        if drain_start:
            self.events.append((self.cycle, "drain", top, []))
        if bank_off:
            self.events.append((self.cycle, "shutdown", top, []))
        if wake_complete:
            self.events.append((self.cycle, "awake", self.count, []))

        # Next state
        self.restart = 0
        if self.waking:
            self.timer -= 1
        if wake_start:
            if settings.wake_latency == 0:
                self.count += 1
            else:
                self.waking = True
                self.timer = settings.wake_latency - 1
        if wake_complete:
            self.waking = False
            self.count += 1
        if undrain:
            self.draining = False
        if drain_start:
            self.draining = True
        if bank_off:
            self.draining = False
            self.restart = 1 << top
            self.count -= 1

        self.settle = SUM_STAGES if change else max(self.settle - 1, 0)
        self.dwell = min(self.dwell + 1, (1 << 24) - 1) if drain_hold and not drain_start else 0
        if change or window_end:
            self.window_position = 0
            self.pressure = 0
        else:
            self.window_position += 1
            self.pressure += int(wait)
        self.pending = not change and (hit or (self.pending and not window_end))
        self.request = bool(request)
