# Register map and access layer

from collections import deque
from dataclasses import dataclass

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import Event, FallingEdge, RisingEdge, Timer
from cocotb.utils import get_sim_time

from . import env as env_module

from model.geometry import COMMIT_MARGIN, NUM_CLASSES

RW = "RW"
RO = "RO"
WO = "WO"
W1C = "W1C"
WC = "WC"

ACTIVE_OFFSET = 0x2000
PORT_COUNTER_BASE = 0x4000
PORT_COUNTER_STRIDE = 0x20
BANK_COUNTER_BASE = 0x4400
BANK_COUNTER_STRIDE = 0x20
LINK_COUNTER_BASE = 0x4600
LINK_COUNTER_STRIDE = 0x08
QUEUE_COUNTER_BASE = 0x8000
QUEUE_COUNTER_STRIDE = 0x80
COUNTER_HIGH_BITS = 16

IRQ_BITS = (
    "WALK_UNCORRECTABLE",
    "LIST_UNCORRECTABLE",
    "RECLAIM_UNCORRECTABLE",
    "SCRUB_UNCORRECTABLE",
    "LINK_CORRECTED",
    "DOUBLE_ALLOC",
    "DOUBLE_FREE",
    "AUDIT_MISMATCH",
    "COMMIT_REFUSED",
    "COMMIT_APPLIED",
    "SWEEP_DONE",
    "SWEEP_BLOCKED",
    "FLUSH_DONE",
    "REBUILD_DONE",
    "COPY_POOL_EMPTY",
    "PAGE_STALL",
)

COMMIT_REASONS = ("R_POOL", "R_RESERVE", "R_ALPHA", "R_PORT", "R_POWER", "R_BUSY")


@dataclass(frozen=True)
class Field:
    name: str
    lsb: int
    width: int
    signed: bool = False

    @property
    def mask(self):
        return ((1 << self.width) - 1) << self.lsb

    def encode(self, value):
        low = -(1 << (self.width - 1)) if self.signed else 0
        high = (1 << (self.width - 1)) - 1 if self.signed else (1 << self.width) - 1
        if not low <= value <= high:
            raise ValueError(f"{self.name}: {value} does not fit in {self.width} bits")
        return (value & ((1 << self.width) - 1)) << self.lsb

    def decode(self, word):
        value = (word >> self.lsb) & ((1 << self.width) - 1)
        if self.signed and value >> (self.width - 1):
            value -= 1 << self.width
        return value


@dataclass(frozen=True)
class Register:
    """One register, or one block of registers with a stride and a count."""

    name: str
    offset: int
    kind: str
    fields: tuple
    reset: int = 0
    count: int = 1
    stride: int = 4
    resets: tuple = ()
    wide: bool = False
    high: bool = False
    active: bool = False
    volatile: int = 0
    group: str = ""

    @property
    def mask(self):
        mask = 0
        for item in self.fields:
            mask |= item.mask
        return mask

    def address(self, index=0):
        if not 0 <= index < self.count:
            raise IndexError(f"{self.name}[{index}] is not in the build, which has {self.count}")
        return self.offset + self.stride * index

    def reset_value(self, index=0):
        return self.resets[index] if self.resets else self.reset

    def field(self, name):
        for item in self.fields:
            if item.name == name:
                return item
        raise KeyError(f"{self.name} has no field {name}")


def _bits(*names, start=0):
    return tuple(Field(name, start + number, 1) for number, name in enumerate(names))


def _value(width, lsb=0):
    return (Field("VALUE", lsb, width),)


def _build_map(geometry):
    ports = geometry.num_ports
    banks = geometry.num_banks
    queues = geometry.num_queues
    pages = geometry.num_pages
    index_width = geometry.pages_per_bank.bit_length() - 1
    build_value = ports | NUM_CLASSES << 8 | banks << 16 | index_width << 24
    registers = []

    def add(name, offset, kind, fields, group, **options):
        registers.append(Register(name, offset, kind, tuple(fields), group=group, **options))

    # Identification, commit, global status
    group = "global"
    add("ID", 0x0000, RO, _value(32), group, reset=0x49534D01)
    add("BUILD", 0x0004, RO, (Field("PORTS", 0, 8), Field("CLASSES", 8, 8), Field("BANKS", 16, 8),
                              Field("INDEX_WIDTH", 24, 8)), group, reset=build_value)
    add("COMMIT", 0x0008, WO, _bits("APPLY", "CANCEL"), group)
    add("COMMIT_STATUS", 0x000C, RO, _bits("BUSY", "PENDING", "REFUSED") + _bits(*COMMIT_REASONS, start=8)
        + (Field("APPLIED", 16, 16),), group)
    add("STATUS", 0x0010, RO, _bits("RECLAIM_BUSY", "BACKLOG", "EPOCH", "REBUILD"), group)
    add("FREE_PAGES", 0x0014, RO, _value(16), group, reset=pages)
    add("SHARED_USE", 0x0018, RO, _value(16), group)
    add("UNCHARGED_PAGES", 0x001C, RO, _value(16), group)
    add("RESERVED_USE", 0x0020, RO, _value(16), group)
    add("STALL_CYCLES", 0x0024, WC, _value(32), group)

    # Interrupts
    group = "interrupts"
    add("IRQ_STATUS", 0x0040, W1C, _bits(*IRQ_BITS), group)
    add("IRQ_ENABLE", 0x0044, RW, _bits(*IRQ_BITS), group)
    add("IRQ_SET", 0x0048, WO, _bits(*IRQ_BITS), group)

    # Link ECC, injection and page faults
    group = "link"
    add("LINK_CORRECTED", 0x0080, WC, _value(32), group)
    add("LINK_UNCORRECTABLE", 0x0084, WC, _value(32), group)
    add("LINK_CAPTURE", 0x0088, WC, (Field("PAGE", 0, 16), Field("KIND", 16, 3), Field("UNCORRECTABLE", 30, 1),
                                     Field("VALID", 31, 1)), group)
    add("LINK_INJECT", 0x008C, RW, (Field("PAGE", 0, 16),) + _bits("DOUBLE", "NEXT_CHAIN", "NEXT_PUSH", start=16)
        + (Field("ARM", 31, 1),), group, volatile=1 << 31)
    add("SCRUB_PASSES", 0x0090, WC, _value(32), group)
    add("LIST_CUTS", 0x0094, WC, _value(32), group)
    add("PAGE_FAULTS", 0x0098, WC, (Field("ALLOC", 0, 16), Field("FREE", 16, 16)), group)
    add("PAGE_CAPTURE", 0x009C, WC, (Field("PAGE", 0, 16), Field("FREE", 30, 1), Field("VALID", 31, 1)), group)

    # Bank power state and free pages
    group = "banks"
    add("BANK_AWAKE", 0x0100, RO, _value(banks), group, reset=0x3)
    add("BANK_DRAINING", 0x0104, RO, _value(banks), group)
    add("BANK_LIGHT_SLEEP", 0x0108, RO, _value(banks), group)
    add("BANK_REBUILD", 0x010C, RO, _value(banks), group)
    add("LINK_LIGHT_SLEEP", 0x0110, RO, _value(banks), group)
    add("BANK_FREE", 0x0140, RO, _value(12), group, reset=geometry.pages_per_bank, count=banks)

    # Leak sweep, audit and flush
    group = "sweep"
    add("SWEEP_CTRL", 0x0200, WO, _bits("START"), group)
    add("SWEEP_TIMEOUT", 0x0204, RW, _value(32), group, reset=0x00100000)
    add("SWEEP_STATUS", 0x0208, RO, _bits("BUSY", "DONE", "BLOCKED", "EPOCH") + (Field("FREED", 16, 16),), group)
    add("AUDIT_STATUS", 0x020C, W1C, _bits("MISMATCH"), group)
    add("AUDIT_ALLOCATED", 0x0210, RO, _value(16), group)
    add("SWEEP_AUTO", 0x0214, RW, _bits("ENABLE"), group)
    add("FLUSH_CTRL", 0x0280, WO, (Field("QUEUE", 0, 7), Field("START", 31, 1)), group)
    add("FLUSH_STATUS", 0x0284, RO, _bits("BUSY", "REFUSED") + (Field("QUEUE", 8, 7), Field("REMOVED", 16, 16)), group)

    # Shadow settings, each with an active copy
    group = "settings"
    shift_fields = (Field("GREEN_SHIFT", 4, 4, signed=True), Field("YELLOW_SHIFT", 8, 4, signed=True))
    settings = [
        ("CLASS_PROFILE", 0x1000, _bits("SCHEDULED", "OVERFLOW") + shift_fields,
         dict(count=NUM_CLASSES, resets=tuple(0xE03 if number >= 6 else 0xE00 for number in range(NUM_CLASSES)))),
        ("SHARED_SIZE", 0x1020, _value(16), dict(reset=pages - COMMIT_MARGIN)),
        ("ENQUEUE_BACKLOG", 0x1024, _value(8), dict(reset=0x40)),
        ("RECLAIM_SHARE", 0x1028, _value(8), dict(reset=0x08)),
        ("SCRUB_INTERVAL", 0x102C, _value(16), dict(reset=0x0400)),
        ("LIGHT_SLEEP_IDLE", 0x1030, _value(16), dict(reset=0x0040)),
        ("MIN_AWAKE", 0x1034, _value(5), dict(reset=0x02)),
        ("WAKE_MARK", 0x1038, _value(16), dict(reset=0x0100)),
        ("DRAIN_MARK", 0x103C, _value(16), dict(reset=0x0400 if geometry.name == "large" else 0x0200)),
        ("DWELL", 0x1040, _value(24), dict(reset=0x001000)),
        ("WAKE_LATENCY", 0x1044, _value(16), dict(reset=0x0080)),
        ("PRESSURE", 0x1048, (Field("LIMIT", 0, 16), Field("WINDOW", 16, 16)), dict(reset=0x01000010)),
        ("PORT", 0x1080, (Field("MAX_LENGTH", 0, 14), Field("SPEED", 16, 3)), dict(reset=0x00043FFF, count=ports)),
        ("INGRESS_LIMIT", 0x10C0, _value(16), dict(reset=pages, count=ports)),
        ("RESERVATION", 0x1200, _value(16), dict(count=queues)),
    ]
    for name, offset, fields, options in settings:
        add(name, offset, RW, fields, group, **options)
    for name, offset, fields, options in settings:
        add("ACTIVE_" + name, offset + ACTIVE_OFFSET, RO, fields, "active", active=True, **options)

    # Per-port counters, 32 bits and saturating
    group = "port counters"
    for name, offset, kind in (("RX_TKEEP_GAP", 0x00, WC), ("RX_OVER_LENGTH", 0x04, WC), ("RX_ERROR_BIT", 0x08, WC),
                               ("RX_NO_DESTINATION", 0x0C, WC), ("TX_ABORTED", 0x10, WC),
                               ("INGRESS_SHARED", 0x14, RO)):
        add(name, PORT_COUNTER_BASE + offset, kind, _value(32), group, count=ports, stride=PORT_COUNTER_STRIDE)

    # Per-bank, per-link-bank and per-queue counters, 48 bits in a low and a high word. The link-bank counter
    # joins the bank counters' group, because it also moves on an idle block.
    wide = [("bank counters", BANK_COUNTER_BASE, BANK_COUNTER_STRIDE, banks,
             ("CYCLES_ACTIVE", "CYCLES_LIGHT_SLEEP", "CYCLES_OFF", "CYCLES_WAKING"), 0x08),
            ("bank counters", LINK_COUNTER_BASE, LINK_COUNTER_STRIDE, banks, ("CYCLES_LINK_LIGHT_SLEEP",), 0x08),
            ("queue counters", QUEUE_COUNTER_BASE, QUEUE_COUNTER_STRIDE, queues,
             ("ADMIT_FRAMES", "ADMIT_CELLS", "DROP_CELLS", "DROP_THRESHOLD", "DROP_INGRESS_LIMIT", "DROP_BACKLOG",
              "DROP_RED", "DROP_COPY_POOL", "FLUSHED", "PEAK_DEPTH"), 0x08)]
    for group, base, stride, count, names, step in wide:
        for number, name in enumerate(names):
            offset = base + step * number
            add(name, offset, WC, _value(32), group, count=count, stride=stride, wide=True)
            add(name + "_HIGH", offset + 4, RO, _value(COUNTER_HIGH_BITS), group, count=count, stride=stride,
                high=True)
    add("DEPTH", QUEUE_COUNTER_BASE + 0x50, RO, _value(32), "queue counters", count=queues,
        stride=QUEUE_COUNTER_STRIDE)
    return registers


class RegisterMap:
    """Every register of one build, by name, with its fields, access type and reset value."""

    def __init__(self, geometry):
        self.geometry = geometry
        self.registers = _build_map(geometry)
        self.by_name = {register.name: register for register in self.registers}
        self.by_address = {}
        for register in self.registers:
            for index in range(register.count):
                self.by_address[register.address(index)] = (register, index)

    def __getitem__(self, name):
        return self.by_name[name]

    def address(self, name, index=0):
        return self.by_name[name].address(index)

    def reset_value(self, name, index=0):
        return self.by_name[name].reset_value(index)

    def entries(self):
        """Yield (register, index, address) for every mapped word."""
        for register in self.registers:
            for index in range(register.count):
                yield register, index, register.address(index)

    def is_mapped(self, address):
        return address in self.by_address

    def encode(self, name, base=0, **fields):
        register = self.by_name[name]
        word = base
        for field_name, value in fields.items():
            item = register.field(field_name)
            word = (word & ~item.mask) | item.encode(value)
        return word

    def decode(self, name, word):
        return {item.name: item.decode(word) for item in self.by_name[name].fields}


@dataclass
class Response:
    data: int
    error: bool
    waits: int


@dataclass
class Transfer:
    write: bool
    address: int
    data: int
    error: bool
    waits: int


class RegisterError(AssertionError):
    pass


class Registers:
    """Register access by name over the testbench's APB master.

    ``regs = Registers(env)`` takes ``env.apb``, the APB pins and ``env.geometry``.

    * ``await regs.read(name, index=0)`` and ``await regs.write(name, value, index=0, strobe=0xF)`` return a
      ``Response(data, error, waits)`` and never raise on ``PSLVERR``. ``read_address`` and ``write_address``
      do the same by byte address.
    * ``await regs.write_fields(name, index=0, **fields)`` reads a setting, replaces the named fields and
      writes it back. Alpha shifts are signed (``GREEN_SHIFT=-2``).
    * ``await regs.commit()`` writes ``COMMIT.APPLY``, waits until ``BUSY`` and ``PENDING`` are clear and
      returns ``COMMIT_STATUS``.
    * ``await regs.read_counter(name, index=0)`` reads a 48-bit counter, low word then high word.

    The helpers other than ``read`` and ``write`` raise ``RegisterError`` on ``PSLVERR`` or a time-out.
    ``regs.map`` is the ``RegisterMap`` of the build, and ``regs.transfers`` holds every APB transfer seen
    on the pins with its error flag and wait states. Do not queue accesses on ``env.apb`` directly while
    a layer access is running.
    """

    def __init__(self, env, timeout=64):
        self.env = env
        self.apb = env.apb
        self.dut = env.dut
        self.map = RegisterMap(env.geometry)
        self.timeout = timeout
        self.transfers = deque(maxlen=4096)
        self.completed = 0
        self._seen = Event()
        cocotb.start_soon(self._watch())

    async def _watch(self):
        dut = self.dut
        waits = 0
        while True:
            await RisingEdge(dut.i_pclk)
            select = dut.apb_psel.value
            enable = dut.apb_penable.value
            if not (select.is_resolvable and enable.is_resolvable and int(select) and int(enable)):
                waits = 0
                continue
            ready = dut.apb_pready.value
            if not (ready.is_resolvable and int(ready)):
                waits += 1
                continue
            write = bool(int(dut.apb_pwrite.value))
            error = dut.apb_pslverr.value
            data = dut.apb_pwdata.value if write else dut.apb_prdata.value
            self.transfers.append(Transfer(write, int(dut.apb_paddr.value),
                                                    int(data) if data.is_resolvable else -1,
                                                    not error.is_resolvable or bool(int(error)), waits))
            self.completed += 1
            waits = 0
            self._seen.set()

    async def _access(self, write, address, value=0, strobe=0xF):
        apb = self.apb
        count = self.completed

        # Returns due before the access starts are gone from what it can show
        model = getattr(self.env, "model", None)
        if model is not None:
            model.access_started(self.env.cycle())
        saved = (apb.pslverr_present, apb.timeout_max)

        # Let the master ignore PSLVERR, which it would raise in its own task, and report it from the pins
        apb.pslverr_present = False
        apb.timeout_max = self.timeout
        try:
            if write:
                await apb.write(address, value, strb=strobe)
            else:
                await apb.read(address)
        finally:
            apb.pslverr_present, apb.timeout_max = saved

        # Wait for the edge that completes the transfer
        while self.completed == count:
            self._seen.clear()
            await self._seen.wait()
        transfer = self.transfers[-1]
        data = 0 if write else transfer.data
        if model is not None:
            model.access_ended(self.env.cycle())
        return Response(data, transfer.error, transfer.waits)

    async def read_address(self, address):
        return await self._access(False, address)

    async def write_address(self, address, value, strobe=0xF):
        return await self._access(True, address, value, strobe)

    async def read(self, name, index=0):
        return await self._access(False, self.map.address(name, index))

    async def write(self, name, value, index=0, strobe=0xF):
        return await self._access(True, self.map.address(name, index), value, strobe)

    async def _checked_read(self, name, index=0):
        response = await self.read(name, index)
        if response.error:
            raise RegisterError(f"read of {name}[{index}] ended with PSLVERR")
        return response.data

    async def write_fields(self, name, index=0, **fields):
        current = await self._checked_read(name, index)
        value = self.map.encode(name, current, **fields)
        response = await self.write(name, value, index)
        if response.error:
            raise RegisterError(f"write of {name}[{index}] = 0x{value:08x} ended with PSLVERR")
        return value

    async def commit(self, limit=4096):
        """Apply the shadow settings and return COMMIT_STATUS once BUSY and PENDING are clear."""
        response = await self.write("COMMIT", self.map.encode("COMMIT", APPLY=1))
        if response.error:
            raise RegisterError("write of COMMIT.APPLY ended with PSLVERR")
        start = self.env.cycle()
        while True:
            status = await self._checked_read("COMMIT_STATUS")
            fields = self.map.decode("COMMIT_STATUS", status)
            if not fields["BUSY"] and not fields["PENDING"]:
                return status
            if self.env.cycle() - start > limit:
                raise RegisterError(f"commit still busy or pending after {limit} core cycles, status 0x{status:08x}")

    async def read_counter(self, name, index=0):
        register = self.map[name]
        if not register.wide:
            return await self._checked_read(name, index)
        low = await self._checked_read(name, index)
        high = await self._checked_read(name + "_HIGH", index)
        return (high & ((1 << COUNTER_HIGH_BITS) - 1)) << 32 | low


class ApbClock:
    """The clock on i_pclk, which a test can restart with another period while the APB port is idle."""

    def __init__(self, dut, clock):
        self.dut = dut
        self.clock = clock
        self.period = clock.period

    async def set_period(self, period_ps):
        # Stop after a falling edge and restart low, so the change makes no short pulse
        await FallingEdge(self.dut.i_pclk)
        self.clock.stop()
        self.clock = Clock(self.dut.i_pclk, period_ps, unit="ps")
        self.clock.start(start_high=False)
        self.period = period_ps
        await Timer(4 * period_ps, unit="ps")


def env_with_apb_clock(env_class, dut, **options):
    """Build an environment and take hold of the clock that it starts on i_pclk."""
    original = env_module.Clock
    started = []

    class Recorded(original):
        def start(self, *args, **kwargs):
            started.append(self)
            return super().start(*args, **kwargs)

    env_module.Clock = Recorded
    try:
        env = env_class(dut, **options)
    finally:
        env_module.Clock = original
    clocks = [clock for clock in started if clock.signal._path == dut.i_pclk._path]
    if len(clocks) != 1:
        raise RegisterError(f"{len(clocks)} clocks started on i_pclk by the environment")
    return env, ApbClock(dut, clocks[0])


@dataclass
class Access:
    write: bool
    address: int
    data: int = 0
    expect: int | None = None


@dataclass
class Completed:
    access: Access
    data: int
    error: bool
    waits: int
    start_ps: int
    end_ps: int


def drive_apb_idle(dut):
    """Take the APB pins to idle, as a master does between transfers."""
    dut.apb_psel.value = 0
    dut.apb_penable.value = 0
    dut.apb_pwrite.value = 0


def drive_apb_setup(dut, write, address, data=0):
    """Drive the setup phase of one transfer with every byte strobe set."""
    dut.apb_psel.value = 1
    dut.apb_penable.value = 0
    dut.apb_pwrite.value = int(write)
    dut.apb_paddr.value = address
    dut.apb_pwdata.value = data
    dut.apb_pstrb.value = 0xF
    dut.apb_pprot.value = 0


class BackToBackApb:
    """Drives the APB pins by hand with each setup phase in the i_pclk cycle after the previous completion."""

    def __init__(self, dut, limit=256, spacing=0):
        self.dut = dut
        self.limit = limit
        self.spacing = spacing

    def _idle(self):
        drive_apb_idle(self.dut)

    async def run(self, accesses):
        dut = self.dut
        done = []
        await FallingEdge(dut.i_pclk)
        try:
            for access in accesses:
                # Setup phase
                drive_apb_setup(dut, access.write, access.address, access.data)
                await FallingEdge(dut.i_pclk)

                # Access phase until the completing edge
                dut.apb_penable.value = 1
                start = int(get_sim_time("ps"))
                waits = 0
                while True:
                    await RisingEdge(dut.i_pclk)
                    ready = dut.apb_pready.value
                    if ready.is_resolvable and int(ready):
                        break
                    waits += 1
                    if waits > self.limit:
                        raise RegisterError(f"access to 0x{access.address:04x} not completed within {self.limit} "
                                            "i_pclk cycles")
                error = dut.apb_pslverr.value
                data = dut.apb_prdata.value
                done.append(Completed(access, int(data) if data.is_resolvable else -1,
                                      not error.is_resolvable or bool(int(error)), waits, start,
                                      int(get_sim_time("ps"))))
                await FallingEdge(dut.i_pclk)

                # Idle cycles between accesses, none for back-to-back
                if self.spacing:
                    self._idle()
                    for _ in range(self.spacing):
                        await FallingEdge(dut.i_pclk)
        finally:
            self._idle()
        return done
