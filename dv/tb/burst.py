# Egress ports held in mid-frame, and account bands for a release burst

from collections import deque
from dataclasses import dataclass

import cocotb
from cocotb.triggers import FallingEdge, RisingEdge
from cocotb.utils import get_sim_time
from cocotbext.axi import AxiStreamFrame

from model.admission import DECISION_LAG, SHARED_USE_DELAY
from model.geometry import BEAT_BYTES

from .admission import register


class EgressHold:
    """Drives i_tx_tready of some egress ports in place of their sinks.

    Each port takes a given number of beats of its next frame and then holds the next one, until the ports are let
    go together and take the rest of their frames at full rate. Frames taken meanwhile go to the model as the sinks
    would hand them on.
    """

    def __init__(self, env, ports):
        self.env = env
        self.ports = list(ports)
        dut = env.dut
        self.ready = {port: getattr(dut, f"tx{port}_tready") for port in self.ports}
        self.valid = {port: getattr(dut, f"tx{port}_tvalid") for port in self.ports}
        self.data = {port: getattr(dut, f"tx{port}_tdata") for port in self.ports}
        self.keep = {port: getattr(dut, f"tx{port}_tkeep") for port in self.ports}
        self.last = {port: getattr(dut, f"tx{port}_tlast") for port in self.ports}
        self.user = {port: getattr(dut, f"tx{port}_tuser") for port in self.ports}
        self.driven = {port: 0 for port in self.ports}
        self.stop = {port: None for port in self.ports}
        self.beats = {port: [] for port in self.ports}
        self.first = {port: None for port in self.ports}
        self.ended = {}
        self.going = False
        self.running = False
        self.done = None

    async def take(self):
        """Stop the sinks while their ports are idle and drive tready low from then on."""
        env = self.env
        busy = [port for port in self.ports if env.model.grants[port] or int(self.valid[port].value)]
        if busy:
            env.fail(f"egress ports {busy} are busy when their tready is taken from the sinks")

        # Stop each sink's loop as its own reset does. A paused sink would still wake on a rising tvalid or tready,
        # take a beat and drive tready low.
        for port in self.ports:
            env.sinks[port]._handle_reset(True)
        await FallingEdge(env.dut.i_clk)
        for port in self.ports:
            self.ready[port].value = 0
        self.running = True
        self.done = cocotb.start_soon(self._run())

    def stop_after(self, port, beats):
        """Take this many beats of the frame in progress on a port, or of its next frame, and hold the next one."""
        self.stop[port] = beats

    def taken(self, port):
        return len(self.beats[port])

    def holding(self):
        """Ports that offer a beat and have taken as many as they were told."""
        return [port for port in self.ports
                if self.stop[port] is not None and len(self.beats[port]) == self.stop[port]
                and int(self.valid[port].value)]

    async def wait_holding(self, limit, what):
        """Wait until every port holds at its stop."""
        env = self.env
        waited = 0
        while len(self.holding()) != len(self.ports):
            if waited >= limit:
                state = "; ".join(f"port {port}: {len(self.beats[port])} of {self.stop[port]} beats taken, tvalid "
                                  f"{self.valid[port].value}" for port in self.ports)
                env.fail(f"{what} not reached within {limit} cycles ({state})")
            await env.cycles(8)
            waited += 8

    async def let_go(self, edge):
        """Raise tready on every port after the falling edge before the given cycle, so that each port takes a beat
        at that cycle's rising edge and the rest of its frame from then on."""
        env = self.env
        if env.cycle() >= edge - 1:
            env.fail(f"ports to be let go at cycle {edge}, which is already at cycle {env.cycle()}")

        # Stop on the rising edge of the cycle before, so that the next falling edge raises tready
        await env.cycles(edge - 2 - env.cycle())
        while env.cycle() < edge - 1:
            await RisingEdge(env.dut.i_clk)
        self.going = True

    async def hand_back(self):
        """Drive tready low and give the ports back to their sinks."""
        self.running = False
        await self.done
        for port in self.ports:
            self.ready[port].value = 0
        await RisingEdge(self.env.dut.i_clk)
        for port in self.ports:
            self.env.sinks[port]._handle_reset(False)

    async def _run(self):
        env = self.env
        clock = env.dut.i_clk
        while self.running:
            await RisingEdge(clock)
            cycle = env.cycle()
            for port in self.ports:
                if self.driven[port] and int(self.valid[port].value):
                    self._beat(port, cycle)
            await FallingEdge(clock)
            for port in self.ports:
                wanted = self._wanted(port)
                if wanted != self.driven[port]:
                    self.ready[port].value = wanted
                    self.driven[port] = wanted

    def _wanted(self, port):
        if not self.running or port in self.ended:
            return 0
        if self.going:
            return 1
        stop = self.stop[port]
        return int(stop is not None and len(self.beats[port]) < stop)

    def _beat(self, port, cycle):
        if not self.beats[port]:
            self.first[port] = get_sim_time("ps")
        self.beats[port].append((int(self.data[port].value), int(self.keep[port].value), int(self.user[port].value)))
        if not int(self.last[port].value):
            return

        # Hand the frame on as the sink would, one entry per byte lane
        data = bytearray()
        keep = []
        user = []
        for word, lanes, tuser in self.beats[port]:
            for lane in range(BEAT_BYTES):
                data.append(word >> (8 * lane) & 0xFF)
                keep.append(lanes >> lane & 1)
                user.append(tuser)
        frame = AxiStreamFrame(tdata=data, tkeep=keep, tuser=user)
        frame.sim_time_start = self.first[port]
        frame.sim_time_end = get_sim_time("ps")
        self.beats[port] = []
        self.ended[port] = cycle
        self.env._deliver(port, frame)


@dataclass
class AccountSample:
    cycle: int
    allocated: int
    uncharged_low: float
    uncharged_high: float
    tracked: int
    shared_low: float
    shared_high: float


@dataclass
class AccountReading:
    name: str
    value: int
    start: int
    end: int
    low: float
    high: float
    tracked: int
    allocated: tuple

    def describe(self):
        return (f"{self.name} {self.value} read over cycles {self.start} to {self.end}, model {self.low:.0f} to "
                f"{self.high:.0f}, {self.tracked} tracked released pages not yet freed, {self.allocated[0]} to "
                f"{self.allocated[1]} pages allocated")


class ReleaseAccounts:
    """The model's bands of UNCHARGED_PAGES and SHARED_USE at every edge, with a page that no copy pays for left out
    of the low bounds for the given number of cycles after its last paying copy ended.

    The model keeps its log of such pages for at least DECISION_LAG + SHARED_USE_DELAY cycles, which caps the bound
    that can be given. Copies with an open admission decision widen the model's bands, so pages that the
    test knows to be released can be tracked one by one: each of them must be in both accounts from the bound after
    its release until it is freed.
    """

    def __init__(self, env, bound, keep=1024):
        kept = DECISION_LAG + SHARED_USE_DELAY
        if bound > kept:
            env.fail(f"a release bound of {bound} cycles is longer than the {kept} cycles the model keeps")
        self.env = env
        self.bound = bound
        self.samples = deque(maxlen=keep)
        self.tracked = {}
        self.freed = set()
        self.start_mark = len(env.pages.free_log)
        self.free_mark = self.start_mark
        self.running = True
        cocotb.start_soon(self._run())

    def stop(self):
        self.running = False

    def track(self, pages, ended):
        """Pages whose last paying copy's charges reached admission in the given cycle."""
        pages = set(pages)
        for page in pages:
            self.tracked[page] = ended

        # Take out those that reclaim has freed already
        self.freed.update(page for _, _, page in self.env.pages.free_log[self.start_mark:] if page in pages)

    def sample(self, cycle):
        env = self.env
        model = env.model
        accounts = model.accounts
        reservation = model.settings.reservation
        allocated = env.allocated_pages()
        log = env.pages.free_log
        self.freed.update(page for _, _, page in log[self.free_mark:] if page in self.tracked)
        self.free_mark = len(log)
        held = [ended for page, ended in self.tracked.items() if page not in self.freed]
        due = sum(1 for ended in held if ended + self.bound < cycle)
        unpaid = accounts.unpaid(cycle, self.bound)
        late = accounts.recent_all.sum(cycle)
        sending = model.sending_cells()
        uncharged_low = max(0, allocated - accounts.pages_high - unpaid, due)
        uncharged_high = max(0, allocated - accounts.pages_low + late + sending)
        shared_low = sum(max(0, low - reserved) for low, reserved in zip(accounts.queue_low, reservation))
        shared_high = sum(max(0, high - reserved) for high, reserved in zip(accounts.queue_high, reservation))
        reserved_high = sum(min(high, reserved) for high, reserved in zip(accounts.queue_high, reservation))
        low = shared_low + uncharged_low

        # Every allocated page outside the reserved parts is in U once paid for or past the bound, unless a flush
        # removed its last copy within the bound, which the ports do not show
        removals = model.flushing or any(flush.done is None or flush.done >= cycle - self.bound
                                         for flush in model.flushes)
        if not removals:
            low = max(low, allocated - reserved_high - unpaid)
        return AccountSample(cycle, allocated, uncharged_low, uncharged_high, len(held), low,
                             max(low, shared_high + uncharged_high))

    async def _run(self):
        env = self.env
        while self.running:
            await env.edge
            self.samples.append(self.sample(env.cycle()))

    async def read(self, name):
        """Read UNCHARGED_PAGES or SHARED_USE and return it with the widest band over the cycles it can show."""
        env = self.env
        start = env.cycle()
        value = await register(env, name) & 0xFFFF
        end = env.cycle()
        samples = [sample for sample in self.samples if start - SHARED_USE_DELAY <= sample.cycle <= end]
        if not samples:
            env.fail(f"no account sample over cycles {start} to {end}")
        tracked = min(sample.tracked for sample in samples)
        if name == "UNCHARGED_PAGES":
            low = min(sample.uncharged_low for sample in samples)
            high = max(sample.uncharged_high for sample in samples)
        else:
            low = min(sample.shared_low for sample in samples)
            high = max(sample.shared_high for sample in samples)
        allocated = (min(sample.allocated for sample in samples), max(sample.allocated for sample in samples))
        return AccountReading(name, value, start, end, low, high, tracked, allocated)
