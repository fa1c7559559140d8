# Bank power settings, load sources and bank monitor

from dataclasses import dataclass, replace

import cocotb

from model.geometry import LINK_SCRUB_KINDS, cells_of

from .admission import register, registers
from .env import CLOSED_EDGES, MAC_FIFO_BYTES
from .regs import RegisterError, Registers
from .scheduler import line_cycles

BANK_NETS = ("bank_awake", "bank_waking", "bank_draining", "alloc_available", "alloc_stall")
WAKE_MARK_FACTOR = 0.83
WAKE_MARK_OFFSET = 32


@dataclass(frozen=True)
class PowerSettings:
    min_awake: int = 2
    wake_mark: int = 0x0100
    drain_mark: int = 0x0400
    dwell: int = 0x001000
    wake_latency: int = 0x0080
    pressure_limit: int = 0x0010
    pressure_window: int = 0x0100

    def with_(self, **changes):
        return replace(self, **changes)

    def problems(self, geometry):
        """Reasons the specification gives for refusing these settings, and the wake mark rule."""
        found = []
        if not 2 <= self.min_awake <= geometry.num_banks:
            found.append(f"MIN_AWAKE {self.min_awake} outside 2 to {geometry.num_banks}")
        if self.drain_mark <= self.wake_mark:
            found.append(f"DRAIN_MARK {self.drain_mark} not above WAKE_MARK {self.wake_mark}")
        if self.pressure_window < self.pressure_limit:
            found.append(f"pressure window {self.pressure_window} below the limit {self.pressure_limit}")
        if self.wake_mark < WAKE_MARK_FACTOR * (self.wake_latency + WAKE_MARK_OFFSET):
            found.append(f"WAKE_MARK {self.wake_mark} below 0.83 x (WAKE_LATENCY {self.wake_latency} + 32)")
        if not (0 <= self.wake_mark < 1 << 16 and 0 <= self.drain_mark < 1 << 16 and 0 < self.dwell < 1 << 24
                and 0 <= self.wake_latency < 1 << 16):
            found.append("a value does not fit its field")
        return found


def reset_settings(geometry):
    return PowerSettings(drain_mark=0x0400 if geometry.name == "large" else 0x0200)


def wake_every_bank(settings):
    # A wake mark above the whole buffer keeps the wake condition true until every bank is awake, and the drain
    # mark above it keeps every bank from draining
    return settings.with_(wake_mark=0xFFFE, drain_mark=0xFFFF)


class BankMonitor:
    """Checks the bank power rules at every edge and keeps the live pages of each bank."""

    def __init__(self, env):
        self.env = env
        top = env.top
        missing = [name for name in BANK_NETS if not hasattr(top, name)]
        if missing:
            env.fail(f"observation nets {', '.join(missing)} are not in ism_top, so the bank power rules cannot "
                     "be checked")
        geometry = env.geometry
        self.banks = geometry.num_banks
        self.index_bits = geometry.pages_per_bank.bit_length() - 1
        self.minimum = 2
        self.live = [0] * self.banks
        self.recording = None
        self.wakes = []
        self.drains = []
        self.shutdowns = []
        self.lowest_awake = None
        self.checked_cycles = 0
        self.awake = 0
        self.waking = 0
        self.draining = 0
        cocotb.start_soon(self._run())

    # Bank sets
    def allocatable(self):
        return self.awake & ~self.waking & ~self.draining

    def awake_count(self):
        return bin(self.awake).count("1")

    def highest_awake(self):
        return self.allocatable().bit_length() - 1

    def free_in(self, banks):
        return sum(self.env.geometry.pages_per_bank - self.live[bank] for bank in banks)

    def awake_banks(self, mask=None):
        mask = self.allocatable() if mask is None else mask
        return [bank for bank in range(self.banks) if mask >> bank & 1]

    # Allocations of one frame written alone
    def start_recording(self):
        self.recording = []

    def stop_recording(self):
        recorded, self.recording = self.recording, None
        return recorded

    async def _run(self):
        env = self.env
        top = env.top
        ports = env.geometry.num_ports
        page_bits = self.index_bits + (self.banks - 1).bit_length()
        page_mask = (1 << page_bits) - 1
        sources = len(top.free_valid)
        last_awake = 0
        last_draining = 0
        last_waking = 0
        while True:
            await env.edge
            cycle = env.cycle()

            # Start from zero at every release, where all pages become free
            if not env.core_running():
                self.live = [0] * self.banks
                continue
            if env.edge_after_release(cycle) <= CLOSED_EDGES:
                last_awake = last_draining = last_waking = 0
                continue

            awake = int(top.bank_awake.value)
            waking = int(top.bank_waking.value)
            draining = int(top.bank_draining.value)
            self.awake, self.waking, self.draining = awake, waking, draining
            self.checked_cycles += 1
            count = bin(awake).count("1")
            self.lowest_awake = count if self.lowest_awake is None else min(self.lowest_awake, count)

            # Power states
            if count < self.minimum:
                env.fail(f"cycle {cycle}: {count} banks awake (0x{awake:x}), below the minimum of {self.minimum}")
            if waking & ~awake or draining & ~awake or waking & draining:
                env.fail(f"cycle {cycle}: awake 0x{awake:x}, waking 0x{waking:x}, draining 0x{draining:x} overlap "
                         "wrongly")
            closed = ~awake | waking
            for bank in range(self.banks):
                bit = 1 << bank
                if waking & bit and not last_waking & bit:
                    self.wakes.append((cycle, bank))
                if draining & bit and not last_draining & bit:
                    self.drains.append((cycle, bank))
                if last_awake & bit and not awake & bit:
                    if self.live[bank]:
                        env.fail(f"cycle {cycle}: bank {bank} shut down with {self.live[bank]} pages allocated")
                    if not last_draining & bit:
                        env.fail(f"cycle {cycle}: bank {bank} shut down without draining first")
                    self.shutdowns.append((cycle, bank))

            # Allocation only from awake banks that neither wake nor drain
            if int(top.alloc_valid.value):
                bank = int(top.alloc_bank.value)
                if not (awake & ~waking & ~draining) >> bank & 1:
                    env.fail(f"cycle {cycle}: page allocated in bank {bank} (awake 0x{awake:x}, waking 0x{waking:x}, "
                             f"draining 0x{draining:x})")
                self.live[bank] += 1
                if self.recording is not None:
                    self.recording.append((cycle, bank))

            # Data and link accesses only to powered banks that have woken
            if int(top.bank_write_valid.value):
                bank = int(top.bank_write_page.value) >> self.index_bits
                if closed >> bank & 1:
                    env.fail(f"cycle {cycle}: data write to bank {bank}, which is waking or shut down")
            taken = int(top.read_valid.value) & int(top.read_ready.value)
            if taken:
                pages = int(top.read_page.value)
                for port in range(ports):
                    if taken >> port & 1:
                        bank = (pages >> (page_bits * port) & page_mask) >> self.index_bits
                        if closed >> bank & 1:
                            env.fail(f"cycle {cycle}: port {port} reads bank {bank}, which is waking or shut down")
            links = int(top.link_access_valid.value) & closed & ((1 << self.banks) - 1)
            if links:
                env.fail(f"cycle {cycle}: link access in banks 0x{links:x}, waking or shut down")

            # Frees, counted after the checks of this edge
            freed = int(top.free_valid.value) & int(top.free_ready.value)
            if freed:
                pages = int(top.free_page.value)
                for source in range(sources):
                    if freed >> source & 1:
                        self.live[(pages >> (page_bits * source) & page_mask) >> self.index_bits] -= 1
            last_awake, last_draining, last_waking = awake, draining, waking

    async def started(self):
        await self.env.wait_for(lambda: self.checked_cycles, 64, "first bank sample", step=1)

    async def wait_until(self, condition, limit, what):
        await self.env.wait_for(condition, limit, what, step=4)


async def commit_power(env, monitor, settings):
    """Write the power settings to the shadow registers, commit them and read the active copies back."""
    problems = settings.problems(env.geometry)
    if problems:
        env.fail("power settings outside the specification's limits: " + "; ".join(problems))
    layer = getattr(env, "registers", None)
    if layer is None:
        layer = env.registers = Registers(env)
    words = {
        "MIN_AWAKE": settings.min_awake,
        "WAKE_MARK": settings.wake_mark,
        "DRAIN_MARK": settings.drain_mark,
        "DWELL": settings.dwell,
        "WAKE_LATENCY": settings.wake_latency,
        "PRESSURE": settings.pressure_limit | settings.pressure_window << 16,
    }
    env.log.info("power settings: %s", ", ".join(f"{name} 0x{value:x}" for name, value in words.items()))
    for name, value in words.items():
        response = await layer.write(name, value)
        if response.error:
            raise RegisterError(f"write of {name} = 0x{value:x} ended with PSLVERR, so the power settings cannot "
                                "be committed")

    # Hold the lower minimum while the commit is applied
    monitor.minimum = min(monitor.minimum, settings.min_awake)
    status = await layer.commit()
    fields = layer.map.decode("COMMIT_STATUS", status)
    if fields["REFUSED"]:
        reasons = [name for name, value in fields.items() if name.startswith("R_") and value]
        env.fail(f"power settings refused: {reasons}")
    monitor.minimum = settings.min_awake
    for name, value in words.items():
        response = await layer.read("ACTIVE_" + name)
        if response.error or response.data != value:
            env.fail(f"ACTIVE_{name} reads 0x{response.data:x} after the commit, 0x{value:x} written")
    env.log.info("power settings applied at cycle %d", env.cycle())


class LoadSources:
    """Frames started on each port at a share of line rate, as MACs that keep bytes in a FIFO and cannot pause."""

    def __init__(self, env, make_frame, length):
        self.env = env
        self.make_frame = make_frame
        self.length = length
        self.load = 0.0
        self.running = False
        self.lost = 0
        self.sent = 0
        self.task = None

    def start(self, load):
        self.load = load
        self.running = True
        self.task = cocotb.start_soon(self._run())

    def stop(self):
        self.running = False

    async def _run(self):
        env = self.env
        ports = list(range(env.geometry.num_ports))
        due = {port: env.cycle() + env.rng.random() * line_cycles(self.length) / self.load for port in ports}
        numbers = {port: 0 for port in ports}
        while self.running:
            port = min(ports, key=due.get)
            await env.cycles(max(0, int(due[port]) - env.cycle()))
            if not self.running:
                break
            spec = self.make_frame(port, numbers[port])
            source = env.sources[port]
            backlog = source.queue_occupancy_bytes + (len(spec.data) if source.active else 0)
            if backlog + len(spec.data) > MAC_FIFO_BYTES:
                self.lost += 1
                env.log.error("port %d: MAC FIFO overflow at cycle %d (%d bytes waiting)", port, env.cycle(), backlog)
            else:
                env.send(spec)
                self.sent += 1
            numbers[port] += 1

            # Keep each port's own schedule, so a change of load takes effect from its next frame
            due[port] += line_cycles(self.length) / self.load


def link_figures(env, start, end, first_cycle, last_cycle):
    """Link accesses per delivered cell over a window, by kind with the scrub kinds apart, and the cells."""
    cells = sum(cells_of(len(delivery.copy.expected)) for delivery in env.model.deliveries
                if first_cycle <= delivery.last_cycle < last_cycle)
    kinds = {kind: end["links"][kind] - start["links"][kind] for kind in end["links"]}
    budget = sum(count for kind, count in kinds.items() if kind not in LINK_SCRUB_KINDS)
    per_cell = budget / cells if cells else float("inf")
    shares = {kind: round(count / cells, 3) if cells else None for kind, count in kinds.items()}
    return per_cell, cells, shares


class LinkSleepMonitor:
    """Follows the link accesses of each bank and predicts its light-sleep state from the idle setting.

    A link bank counts as asleep from ``idle`` cycles after its last access until its next access. A bank is
    predicted only from its first access seen here on, because its state before is not known, and a bank that
    wakes, drains or shuts down meanwhile is marked unsure.
    """

    def __init__(self, env, idle):
        self.env = env
        self.banks = env.geometry.num_banks
        self.idle = idle
        self.last_access = [env.cycle()] * self.banks
        self.known = [False] * self.banks
        self.asleep_cycles = [0] * self.banks
        self.accesses = [0] * self.banks
        self.transitions = [0] * self.banks
        self.unsure = set()
        self.awake = 0
        self.history = []
        self.running = True
        cocotb.start_soon(self._run())

    def stop(self):
        self.running = False

    def predicted(self, bank, cycle=None):
        cycle = self.env.cycle() if cycle is None else cycle
        return self.idle > 0 and cycle - self.last_access[bank] > self.idle

    def sure(self, bank):
        return self.known[bank] and bank not in self.unsure and self.awake >> bank & 1

    def predicted_mask(self):
        return sum(1 << bank for bank in range(self.banks) if self.awake >> bank & 1 and self.predicted(bank))

    def since(self, mark):
        """Predicted light-sleep cycles of each bank from a cycle on, from the recorded history."""
        counts = [0] * self.banks
        for cycle, states in self.history:
            if cycle >= mark:
                for bank in range(self.banks):
                    counts[bank] += states >> bank & 1
        return counts

    async def _run(self):
        env = self.env
        top = env.top
        waking_net = top.bank_waking
        draining_net = top.bank_draining
        while self.running:
            await env.edge
            cycle = env.cycle()
            valid = top.link_access_valid.value
            awake = top.bank_awake.value
            if not (valid.is_resolvable and awake.is_resolvable):
                continue
            valid = int(valid)
            awake = int(awake)
            changing = int(waking_net.value) | int(draining_net.value)
            if self.history and (awake != self.awake or changing):
                self.unsure.update(bank for bank in range(self.banks)
                                   if (awake ^ self.awake | changing) >> bank & 1)
            self.awake = awake
            states = 0
            for bank in range(self.banks):
                if valid >> bank & 1:
                    if self.known[bank] and self.predicted(bank, cycle):
                        self.transitions[bank] += 1
                    self.accesses[bank] += 1
                    self.last_access[bank] = cycle
                    self.known[bank] = True
                elif awake >> bank & 1 and self.known[bank] and self.predicted(bank, cycle):
                    states |= 1 << bank
            self.history.append((cycle, states))


async def commit_settings(env, **values):
    """Write shadow settings by name, commit them and wait until the active copies show them."""
    for name, value in values.items():
        await register(env, name, value=value)
    status = await registers(env).commit()
    if status & 1 << 2:
        env.fail(f"commit of {values} refused, COMMIT_STATUS 0x{status:08x}")
    for name, value in values.items():
        start = env.cycle()
        while (active := await register(env, "ACTIVE_" + name)) != value:
            if env.cycle() - start > 512:
                env.fail(f"ACTIVE_{name} reads 0x{active:x} 512 cycles after committing 0x{value:x}")
            await env.cycles(16)
    env.log.info("committed %s by cycle %d", ", ".join(f"{name} {value}" for name, value in values.items()),
                 env.cycle())


async def read_link_counters(env):
    """CYCLES_LINK_LIGHT_SLEEP of every bank, each with the cycles at which its read started and ended."""
    layer = registers(env)
    values = []
    for bank in range(env.geometry.num_banks):
        start = env.cycle()
        value = await layer.read_counter("CYCLES_LINK_LIGHT_SLEEP", bank)
        values.append((value, start, env.cycle()))
    return values


async def clear_link_counters(env):
    """Clear CYCLES_LINK_LIGHT_SLEEP of every bank and return the cycles each clear started and ended."""
    windows = []
    for bank in range(env.geometry.num_banks):
        start = env.cycle()
        await register(env, "CYCLES_LINK_LIGHT_SLEEP", bank, value=0)
        windows.append((start, env.cycle()))
    return windows
