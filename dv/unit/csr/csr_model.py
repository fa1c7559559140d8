# Register map model from the interface specification

from dataclasses import dataclass, field

GEOMETRY = {
    "large": dict(ports=12, classes=8, banks=16, pages_per_bank=2048, index_w=11),
    "small": dict(ports=6, classes=8, banks=8, pages_per_bank=1024, index_w=10),
}

ID_VALUE = 0x49534D01
BUILD_VALUE = {"large": 0x0B10080C, "small": 0x0A080806}
COMMIT_MARGIN = 512
ACTIVE_OFFSET = 0x2000

# Global register offsets
COMMIT = 0x0008
COMMIT_STATUS = 0x000C
STALL_CYCLES = 0x0024
IRQ_STATUS = 0x0040
IRQ_ENABLE = 0x0044
IRQ_SET = 0x0048
LINK_CORRECTED = 0x0080
LINK_UNCORRECTABLE = 0x0084
LINK_CAPTURE = 0x0088
LINK_INJECT = 0x008C
SCRUB_PASSES = 0x0090
LIST_CUTS = 0x0094
PAGE_FAULTS = 0x0098
PAGE_CAPTURE = 0x009C
SWEEP_CTRL = 0x0200
SWEEP_TIMEOUT = 0x0204
AUDIT_STATUS = 0x020C
SWEEP_AUTO = 0x0214
FLUSH_CTRL = 0x0280
FLUSH_STATUS = 0x0284

# Settings
CLASS_PROFILE = 0x1000
SHARED_SIZE = 0x1020
ENQUEUE_BACKLOG = 0x1024
RECLAIM_SHARE = 0x1028
SCRUB_INTERVAL = 0x102C
LIGHT_SLEEP_IDLE = 0x1030
MIN_AWAKE = 0x1034
WAKE_MARK = 0x1038
DRAIN_MARK = 0x103C
DWELL = 0x1040
WAKE_LATENCY = 0x1044
PRESSURE = 0x1048
PORT = 0x1080
INGRESS_LIMIT = 0x10C0
RESERVATION = 0x1200

PORT_COUNTERS = 0x4000
BANK_COUNTERS = 0x4400
LINK_COUNTERS = 0x4600
QUEUE_COUNTERS = 0x8000

# COMMIT_STATUS bits
BUSY, PENDING, REFUSED = 1 << 0, 1 << 1, 1 << 2
R_POOL, R_RESERVE, R_ALPHA, R_PORT, R_POWER, R_BUSY = (1 << bit for bit in range(8, 14))

# Interrupt bits raised inside the register file
IRQ_COMMIT_REFUSED = 8
IRQ_COMMIT_APPLIED = 9
IRQ_PAGE_STALL = 15
IRQ_INTERNAL = (1 << IRQ_COMMIT_REFUSED) | (1 << IRQ_COMMIT_APPLIED) | (1 << IRQ_PAGE_STALL)


def lanes(strobe):
    return sum(0xFF << (8 * lane) for lane in range(4) if strobe >> lane & 1)


@dataclass
class Register:
    name: str
    kind: str  # RW, RO, WO, W1C, WC, IN (read only, follows a unit input), C48 (48-bit counter low or high)
    reset: int = 0
    mask: int = 0xFFFFFFFF
    source: str = ""
    shadow: bool = False
    extra: dict = field(default_factory=dict)


class CsrModel:
    """Expected reads of every mapped register, kept in step with the writes the test makes."""

    def __init__(self, build):
        self.build = build
        g = GEOMETRY[build]
        self.ports, self.classes, self.banks = g["ports"], g["classes"], g["banks"]
        self.queues = self.ports * self.classes
        self.pages_per_bank = g["pages_per_bank"]
        self.pages = self.banks * self.pages_per_bank
        self.map = {}
        self._build_map()
        self.reset()

    # Map
    def _add(self, offset, register):
        self.map[offset] = register

    def _build_map(self):
        add = self._add
        add(0x0000, Register("ID", "RO", ID_VALUE))
        add(0x0004, Register("BUILD", "RO", BUILD_VALUE[self.build]))
        add(COMMIT, Register("COMMIT", "WO"))
        add(COMMIT_STATUS, Register("COMMIT_STATUS", "COMMIT"))
        add(0x0010, Register("STATUS", "IN", 0, 0xF, "status"))
        add(0x0014, Register("FREE_PAGES", "IN", self.pages, 0xFFFF, "free_count"))
        add(0x0018, Register("SHARED_USE", "IN", 0, 0xFFFF, "shared_use"))
        add(0x001C, Register("UNCHARGED_PAGES", "IN", 0, 0xFFFF, "uncharged"))
        add(0x0020, Register("RESERVED_USE", "IN", 0, 0xFFFF, "reserved_use"))
        add(STALL_CYCLES, Register("STALL_CYCLES", "WC"))
        add(IRQ_STATUS, Register("IRQ_STATUS", "W1C", 0, 0xFFFF))
        add(IRQ_ENABLE, Register("IRQ_ENABLE", "RW", 0, 0xFFFF))
        add(IRQ_SET, Register("IRQ_SET", "WO"))
        add(LINK_CORRECTED, Register("LINK_CORRECTED", "WC"))
        add(LINK_UNCORRECTABLE, Register("LINK_UNCORRECTABLE", "WC"))
        add(LINK_CAPTURE, Register("LINK_CAPTURE", "WC"))
        add(LINK_INJECT, Register("LINK_INJECT", "RW", 0, 0x8007FFFF))
        add(SCRUB_PASSES, Register("SCRUB_PASSES", "WC"))
        add(LIST_CUTS, Register("LIST_CUTS", "WC"))
        add(PAGE_FAULTS, Register("PAGE_FAULTS", "WC"))
        add(PAGE_CAPTURE, Register("PAGE_CAPTURE", "WC"))
        add(0x0100, Register("BANK_AWAKE", "IN", 0x3, (1 << self.banks) - 1, "bank_awake"))
        add(0x0104, Register("BANK_DRAINING", "IN", 0, (1 << self.banks) - 1, "bank_draining"))
        add(0x0108, Register("BANK_LIGHT_SLEEP", "IN", 0, (1 << self.banks) - 1, "bank_light_sleep"))
        add(0x010C, Register("BANK_REBUILD", "IN", 0, (1 << self.banks) - 1, "bank_rebuild"))
        add(0x0110, Register("LINK_LIGHT_SLEEP", "IN", 0, (1 << self.banks) - 1, "link_light_sleep"))
        for bank in range(self.banks):
            add(0x0140 + 4 * bank, Register(f"BANK_FREE{bank}", "IN", self.pages_per_bank, 0xFFF,
                                            f"bank_free_count:{bank}"))
        add(SWEEP_CTRL, Register("SWEEP_CTRL", "WO"))
        add(SWEEP_TIMEOUT, Register("SWEEP_TIMEOUT", "RW", 0x00100000))
        add(0x0208, Register("SWEEP_STATUS", "IN", 0, 0xFFFF000F, "sweep_status"))
        add(AUDIT_STATUS, Register("AUDIT_STATUS", "W1C", 0, 0x1))
        add(0x0210, Register("AUDIT_ALLOCATED", "IN", 0, 0xFFFF, "audit_allocated"))
        add(SWEEP_AUTO, Register("SWEEP_AUTO", "RW", 0, 0x1))
        add(FLUSH_CTRL, Register("FLUSH_CTRL", "WO"))
        add(FLUSH_STATUS, Register("FLUSH_STATUS", "IN", 0, 0xFFFF7F03, "flush_status"))

        # Settings, shadow and active
        settings = {}
        for class_id in range(self.classes):
            settings[CLASS_PROFILE + 4 * class_id] = (f"CLASS_PROFILE{class_id}",
                                                       0xE03 if class_id >= self.classes - 2 else 0xE00, 0xFF3)
        settings[SHARED_SIZE] = ("SHARED_SIZE", self.pages - COMMIT_MARGIN, 0xFFFF)
        settings[ENQUEUE_BACKLOG] = ("ENQUEUE_BACKLOG", 0x40, 0xFF)
        settings[RECLAIM_SHARE] = ("RECLAIM_SHARE", 0x08, 0xFF)
        settings[SCRUB_INTERVAL] = ("SCRUB_INTERVAL", 0x0400, 0xFFFF)
        settings[LIGHT_SLEEP_IDLE] = ("LIGHT_SLEEP_IDLE", 0x0040, 0xFFFF)
        settings[MIN_AWAKE] = ("MIN_AWAKE", 0x02, 0x1F)
        settings[WAKE_MARK] = ("WAKE_MARK", 0x0100, 0xFFFF)
        settings[DRAIN_MARK] = ("DRAIN_MARK", self.pages_per_bank // 2, 0xFFFF)
        settings[DWELL] = ("DWELL", 0x001000, 0xFFFFFF)
        settings[WAKE_LATENCY] = ("WAKE_LATENCY", 0x0080, 0xFFFF)
        settings[PRESSURE] = ("PRESSURE", 0x01000010, 0xFFFFFFFF)
        for port in range(self.ports):
            settings[PORT + 4 * port] = (f"PORT{port}", 0x00043FFF, 0x00073FFF)
            settings[INGRESS_LIMIT + 4 * port] = (f"INGRESS_LIMIT{port}", self.pages, 0xFFFF)
        for queue in range(self.queues):
            settings[RESERVATION + 4 * queue] = (f"RESERVATION{queue}", 0, 0xFFFF)
        for offset, (name, reset, mask) in settings.items():
            add(offset, Register(name, "RW", reset, mask, shadow=True))
            add(offset + ACTIVE_OFFSET, Register(name + "_ACTIVE", "ACTIVE", reset, mask))

        # Counters
        port_words = ["RX_TKEEP_GAP", "RX_OVER_LENGTH", "RX_ERROR_BIT", "RX_NO_DESTINATION", "TX_ABORTED"]
        for port in range(self.ports):
            base = PORT_COUNTERS + 0x20 * port
            for index, name in enumerate(port_words):
                add(base + 4 * index, Register(f"{name}{port}", "WC", extra=dict(port=port, index=index)))
            add(base + 0x14, Register(f"INGRESS_SHARED{port}", "IN", 0, 0xFFFF, f"ingress_shared:{port}"))
        for bank in range(self.banks):
            for word in range(8):
                add(BANK_COUNTERS + 0x20 * bank + 4 * word, Register(f"BANK{bank}_{word}", "C48"))
        for bank in range(self.banks):
            for word in range(2):
                add(LINK_COUNTERS + 0x8 * bank + 4 * word, Register(f"LINK{bank}_{word}", "C48"))
        for queue in range(self.queues):
            for word in range(20):
                add(QUEUE_COUNTERS + 0x80 * queue + 4 * word, Register(f"QUEUE{queue}_{word}", "C48"))
            add(QUEUE_COUNTERS + 0x80 * queue + 0x50, Register(f"DEPTH{queue}", "IN", 0, 0xFFFF,
                                                               f"queue_depth:{queue}"))

    def mapped(self, address):
        return address in self.map

    # State
    def reset(self):
        self.values = {offset: reg.reset for offset, reg in self.map.items()
                       if reg.kind in ("RW", "WC", "W1C", "ACTIVE")}
        self.applied = 0
        self.status = 0
        self.hold = 0
        self.flush_refused = False

    def shadow_offsets(self):
        return [offset for offset, reg in self.map.items() if reg.shadow]

    def apply_commit(self):
        for offset in self.shadow_offsets():
            self.values[offset + ACTIVE_OFFSET] = self.values[offset]
        self.applied = (self.applied + 1) & 0xFFFF

    def commit_status(self):
        return self.status | (self.applied << 16)

    # Accesses
    def expected_read(self, address, inputs=None, counters=None):
        """Value a read must return, or None where it depends on state the model does not keep."""
        reg = self.map[address]
        if reg.kind in ("RO",):
            return reg.reset
        if reg.kind in ("WO",):
            return 0
        if reg.kind == "COMMIT":
            return self.commit_status()
        if reg.kind in ("RW", "WC", "W1C", "ACTIVE"):
            value = self.values[address] & reg.mask
            if address == FLUSH_STATUS:
                value |= int(self.flush_refused) << 1
            return value
        if reg.kind == "IN":
            value = reg.reset if inputs is None else inputs(reg.source)
            value &= reg.mask
            if address == FLUSH_STATUS and self.flush_refused:
                value |= 2
            return value
        if reg.kind == "C48":
            if address & 4:
                return self.hold
            value = 0 if counters is None else counters.get(address, 0)
            self.hold = (value >> 32) & 0xFFFF
            return value & 0xFFFFFFFF
        raise ValueError(reg.kind)

    def write(self, address, data, strobe=0xF, locked=False):
        """Update the model for a write; returns True when the write must end with PSLVERR."""
        reg = self.map[address]
        mask = lanes(strobe)
        if reg.shadow and locked:
            return True
        if reg.kind == "RW":
            old = self.values[address]
            self.values[address] = ((old & ~mask) | (data & mask)) & reg.mask
        elif reg.kind == "WC":
            self.values[address] &= ~mask
        elif reg.kind == "W1C":
            self.values[address] &= ~(data & mask)
        elif address == IRQ_SET:
            self.values[IRQ_STATUS] |= data & mask & 0xFFFF
        elif address == FLUSH_CTRL and strobe & 0x8 and data >> 31 & 1:
            queue = data & 0x7F if strobe & 1 else 0
            self.flush_refused = queue >= self.queues
        return False

    # Commit check on the shadow copy
    def commit_reasons(self):
        values = self.values
        reasons = 0
        reservations = [values[RESERVATION + 4 * q] for q in range(self.queues)]
        if sum(reservations) + values[SHARED_SIZE] + COMMIT_MARGIN > self.pages:
            reasons |= R_POOL
        profiles = [values[CLASS_PROFILE + 4 * c] for c in range(self.classes)]
        if any(r and not profiles[q % self.classes] & 1 for q, r in enumerate(reservations)):
            reasons |= R_RESERVE

        def signed(nibble):
            return nibble - 16 if nibble & 8 else nibble

        if any(not -6 <= signed(p >> shift & 0xF) <= 3 for p in profiles for shift in (4, 8)):
            reasons |= R_ALPHA
        ports = [values[PORT + 4 * p] for p in range(self.ports)]
        if any((v & 0x3FFF) == 0 or (v >> 16 & 7) > 4 for v in ports):
            reasons |= R_PORT
        if (not 2 <= values[MIN_AWAKE] <= self.banks or values[DRAIN_MARK] <= values[WAKE_MARK]
                or values[PRESSURE] >> 16 < values[PRESSURE] & 0xFFFF or values[RECLAIM_SHARE] == 0):
            reasons |= R_POWER
        return reasons

    def lowers_shared(self):
        return self.values[SHARED_SIZE] < self.values[SHARED_SIZE + ACTIVE_OFFSET]

    def lowers(self):
        """Whether a commit of the shadow copy lowers the shared size or a reservation, and so waits pending."""
        reservations = [RESERVATION + 4 * queue for queue in range(self.queues)]
        return self.lowers_shared() or any(self.values[offset] < self.values[offset + ACTIVE_OFFSET]
                                           for offset in reservations)
