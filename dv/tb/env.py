# Top-level test environment

import logging
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, RisingEdge, Timer
from cocotb.utils import get_sim_time
from cocotbext.apb import ApbBus, ApbMaster
from cocotbext.axi import AxiStreamBus, AxiStreamSink, AxiStreamSource

from model import MmuModel, ModelError, geometry_of
from model.geometry import INIT_CYCLES, LINK_KINDS

from .scheduler import Scheduler, line_cycles
from .traffic import Forwarding, to_axis

CLOCK_PS = 2352
PCLK_PS = 9870
CLOSED_EDGES = INIT_CYCLES + 2
MAC_FIFO_BYTES = 2048


class TopEnv:
    def __init__(self, dut, seed=None, watchdog=None):
        self.dut = dut
        self.top = dut.u_top
        self.checker = dut.u_top.u_checker
        self.log = logging.getLogger("cocotb.top")
        self.log.setLevel(logging.INFO)
        self.rng = random.Random(seed if seed is not None else cocotb.RANDOM_SEED)
        self.geometry = geometry_of(len(dut.i_deq_valid))
        self.model = MmuModel(self.geometry, self.log)
        self.model.set_page_source(self.allocated_pages)
        self.model.set_clock(self.cycle)
        self.reserve_version = None
        self.reserve_margin = self.geometry.num_pages
        self.forwarding = Forwarding(self.geometry, self.rng)
        self.edge = RisingEdge(dut.i_clk)
        self.first_beat = {}
        self.release_cycle = None
        self.tx_listeners = []

        # Quiet the per-frame logs of the stream models
        for name in ("cocotb.ism_tb_top", "cocotb.apb_master", "cocotb.apb_host"):
            logging.getLogger(name).setLevel(logging.WARNING)

        dut.i_rst_n.value = 0
        dut.i_presetn.value = 0
        dut.i_deq_valid.value = 0
        dut.i_deq_class.value = 0
        Clock(dut.i_clk, CLOCK_PS, unit="ps").start()
        Clock(dut.i_pclk, PCLK_PS, unit="ps").start()

        ports = self.geometry.num_ports
        self.sources = []
        self.sinks = []
        for port in range(ports):
            source = AxiStreamSource(AxiStreamBus.from_prefix(dut, f"rx{port}"), dut.i_clk, dut.i_rst_n,
                                     reset_active_level=False)
            sink = AxiStreamSink(AxiStreamBus.from_prefix(dut, f"tx{port}"), dut.i_clk, dut.i_rst_n,
                                 reset_active_level=False)
            source.log.setLevel(logging.WARNING)
            sink.log.setLevel(logging.WARNING)
            self.sources.append(source)
            self.sinks.append(sink)
        self.apb = ApbMaster(ApbBus.from_prefix(dut, "apb"), dut.i_pclk)
        self.apb.log.setLevel(logging.WARNING)
        self.scheduler = Scheduler(self, random.Random(self.rng.getrandbits(32)))

        cocotb.start_soon(self._ingress_monitor())
        cocotb.start_soon(self.scheduler.run())
        for port in range(ports):
            cocotb.start_soon(self._egress_monitor(port))
        if watchdog:
            cocotb.start_soon(self._watchdog(watchdog))

    # Time
    def cycle(self):
        return int(get_sim_time("ps")) // CLOCK_PS

    async def cycles(self, count):
        # A timer wakes Python once, where counting edges would wake it every cycle
        if count > 0:
            await Timer(count * CLOCK_PS, unit="ps")

    async def _watchdog(self, limit):
        await Timer(limit * CLOCK_PS, unit="ps")
        self.fail(f"watchdog: test still running after {limit} cycles")

    def fail(self, message):
        self.log.error(message)
        raise ModelError(message)

    # Resets
    async def start(self):
        self.log.info("start: both resets for 8 cycles on a %s build", self.geometry.name)
        self.fill_unknown_cell_data()
        await ClockCycles(self.dut.i_clk, 8)
        await FallingEdge(self.dut.i_pclk)
        self.dut.i_presetn.value = 1
        await self.release_core()

    def fill_unknown_cell_data(self):
        """Give each unknown word of the ingress cell FIFOs a random value, as Verilator's start state does.

        The FIFOs are data storage that no reset clears. The bytes of a cell after the end of its frame are
        never written and go to the bank unchanged, where a check of the registered write compares them with
        ==, which an unknown byte fails although its value is never used. Control state stays unknown.
        """
        rng = random.Random(f"cell fifo {cocotb.RANDOM_SEED}")
        filled = 0
        for port in range(self.geometry.num_ports):
            fifo = self.top.g_ingress[port].u_ingress.fifo_data_r
            for index in range(len(fifo)):
                word = fifo[index]
                if not word.value.is_resolvable:
                    word.value = rng.getrandbits(len(word))
                    filled += 1
        if filled:
            self.log.info("start: %d unknown ingress cell FIFO words given random values", filled)

    async def core_reset(self, cycles=8):
        self.log.info("core reset at cycle %d for %d cycles", self.cycle(), cycles)
        await FallingEdge(self.dut.i_clk)
        self.assert_core_reset()
        await ClockCycles(self.dut.i_clk, cycles)
        await self.release_core()

    def assert_core_reset(self):
        """Pull i_rst_n low now, after taking what the sinks hold, and reset the model and the scheduler."""
        self.flush_sinks()
        self.dut.i_rst_n.value = 0
        self.model.reset()
        self.scheduler.reset()

    async def release_core(self, on_falling_edge=True, extra_closed_edges=0):
        if on_falling_edge:
            await FallingEdge(self.dut.i_clk)
        self.flush_sinks()
        self.model.reset()
        self.dut.i_rst_n.value = 1
        self.release_cycle = self.cycle() + 1
        self.first_beat = {}
        await ClockCycles(self.dut.i_clk, CLOSED_EDGES + extra_closed_edges)

    async def apb_reset(self, cycles=4):
        await FallingEdge(self.dut.i_pclk)
        self.dut.i_presetn.value = 0
        await ClockCycles(self.dut.i_pclk, cycles)
        await FallingEdge(self.dut.i_pclk)
        self.dut.i_presetn.value = 1

    def edge_after_release(self, cycle):
        return cycle - self.release_cycle + 1

    # Unknown values
    def core_running(self):
        """True while the core reset input is high, after the first release."""
        return self.release_cycle is not None and _is_high(self.dut.i_rst_n)

    def ports_open(self, cycle):
        """True from the first open edge after a release, where every control output must be known."""
        return self.core_running() and self.edge_after_release(cycle) > CLOSED_EDGES

    def known(self, cycle, **values):
        """Return whether all values are known, and fail on an unknown one once the ports are open."""
        unknown = [name for name, value in values.items() if not value.is_resolvable]
        if not unknown:
            return True
        # Before and during reset and during the initialization, the specification allows unknown outputs
        if self.ports_open(cycle):
            shown = ", ".join(f"{name} {values[name]}" for name in unknown)
            self.fail(f"cycle {cycle}: unknown {shown} at edge {self.edge_after_release(cycle)} after the release")
        return False

    # Monitors
    async def _ingress_monitor(self):
        top = self.top
        ports = self.geometry.num_ports
        user_w = self.geometry.rx_user_w
        user_mask = (1 << user_w) - 1
        while True:
            await self.edge
            self._update_reserve_check()

            # Take no beat in reset, where tready may still be unknown
            if not self.core_running():
                continue
            cycle = self.cycle()
            valid = top.i_rx_tvalid.value
            ready = top.o_rx_tready.value
            if not self.known(cycle, i_rx_tvalid=valid, o_rx_tready=ready):
                continue
            taken = int(valid) & int(ready)
            if not taken:
                continue
            data = int(top.i_rx_tdata.value)
            keep = int(top.i_rx_tkeep.value)
            last = int(top.i_rx_tlast.value)
            user = int(top.i_rx_tuser.value)
            for port in range(ports):
                if taken >> port & 1:
                    self.first_beat.setdefault(port, cycle)
                    self.model.rx_beat(port, cycle, data >> (64 * port) & (2**64 - 1), keep >> (8 * port) & 0xFF,
                                       bool(last >> port & 1), user >> (user_w * port) & user_mask)

    async def _egress_monitor(self, port):
        sink = self.sinks[port]
        while True:
            frame = await sink.recv(compact=False)
            self._deliver(port, frame)

    def _deliver(self, port, frame):
        first = int(frame.sim_time_start) // CLOCK_PS
        last = int(frame.sim_time_end) // CLOCK_PS
        delivery = self.model.tx_frame(port, frame.tdata, frame.tkeep, frame.tuser, first, last)
        for listener in self.tx_listeners:
            listener(delivery)

    def flush_sinks(self):
        for port, sink in enumerate(self.sinks):
            while not sink.empty():
                self._deliver(port, sink.recv_nowait(compact=False))

    # Stimulus
    def send(self, spec):
        self.sources[spec.src].send_nowait(to_axis(spec, self.rng, self.geometry.rx_user_w))

    async def line_rate(self, make_frame, frames, ports=None, until=None):
        """Start frames on each port at line rate, as a MAC that keeps bytes in a FIFO while tready is low.

        Each port stops after the given number of frames, or at the cycle given by until.
        """
        ports = list(ports if ports is not None else range(self.geometry.num_ports))
        start = self.cycle()
        due = {port: start + self.rng.random() * 8 for port in ports}
        sent = {port: 0 for port in ports}
        lost = 0
        while ports:
            port = min(ports, key=due.get)
            if until is not None and due[port] >= until:
                ports.remove(port)
                continue
            await self.cycles(max(0, int(due[port]) - self.cycle()))
            spec = make_frame(port, sent[port])
            source = self.sources[port]
            backlog = source.queue_occupancy_bytes + (len(spec.data) if source.active else 0)
            if backlog + len(spec.data) > MAC_FIFO_BYTES:
                lost += 1
                self.log.error("port %d: MAC FIFO overflow at cycle %d (%d bytes waiting)", port, self.cycle(), backlog)
            else:
                self.send(spec)
            sent[port] += 1
            due[port] += line_cycles(len(spec.data))
            if sent[port] == frames:
                ports.remove(port)
        return lost

    def settled(self):
        """The model expects nothing more and the design shows no queued copy, which covers copies whose
        admission the model left open."""
        value = self.top.o_q_nonempty.value
        return self.model.idle() and value.is_resolvable and not int(value)

    async def wait_settled(self, limit):
        # Copies still in the enqueue backlog do not show on o_q_nonempty, so the state must hold for a while
        waited = 0
        while waited < limit:
            if self.settled():
                await self.cycles(64)
                if self.settled():
                    return
            await self.cycles(16)
            waited += 16

    def sources_idle(self):
        return all(source.idle() for source in self.sources)

    def set_backpressure(self, ready_share, ports=None):
        for port in ports if ports is not None else range(self.geometry.num_ports):
            if ready_share >= 1.0:
                self.sinks[port].clear_pause_generator()
                self.sinks[port].pause = False
            else:
                rng = random.Random(self.rng.getrandbits(32))
                self.sinks[port].set_pause_generator(_pauses(rng, ready_share))

    def set_ingress_gaps(self, valid_share, ports=None):
        for port in ports if ports is not None else range(self.geometry.num_ports):
            if valid_share >= 1.0:
                self.sources[port].clear_pause_generator()
                self.sources[port].pause = False
            else:
                rng = random.Random(self.rng.getrandbits(32))
                self.sources[port].set_pause_generator(_pauses(rng, valid_share))

    # Observation nets
    def free_count(self):
        return int(self.top.free_count.value)

    def allocated_pages(self):
        value = self.top.free_count.value
        return self.geometry.num_pages - int(value) if value.is_resolvable else 0

    def _update_reserve_check(self):
        # Give the checker the pages of frames with a queued copy and the reserved pages not yet used whenever the
        # model's accounts change
        model = self.model
        if model.version == self.reserve_version:
            return
        self.reserve_version = model.version
        enabled = model.reservations_set()
        charged = model.charged_pages() if enabled else 0
        unused = model.reserved_unused() if enabled else 0
        self.checker.reserve_charged.value = charged
        self.checker.reserve_unused.value = unused
        self.checker.reserve_check.value = int(enabled)
        if enabled:
            self.reserve_margin = min(self.reserve_margin, self.geometry.num_pages - charged - unused)

    def counters(self):
        checker = self.checker
        ports = self.geometry.num_ports
        reads = int(checker.reads_r.value)
        links = int(checker.links_r.value)
        bank_writes = int(checker.bank_writes_r.value)
        return {
            "cycles": int(checker.cycles_r.value),
            "writes": int(checker.writes_r.value),
            "allocs": int(checker.allocs_r.value),
            "frees": int(checker.frees_r.value),
            "awake_sum": int(checker.awake_sum_r.value),
            "dry_stall": int(checker.dry_stall_r.value),
            "reads": [reads >> (32 * port) & 0xFFFFFFFF for port in range(ports)],
            "bank_writes": [bank_writes >> (32 * bank) & 0xFFFFFFFF for bank in range(self.geometry.num_banks)],
            "links": {kind: links >> (32 * code) & 0xFFFFFFFF for code, kind in enumerate(LINK_KINDS)},
        }

    # Completion
    async def wait_for(self, condition, limit, what, step=16):
        waited = 0
        while not condition():
            if waited >= limit:
                self.fail(f"{what} not reached within {limit} cycles")
            await self.cycles(step)
            waited += step
        return waited

    async def drain(self, limit=20000):
        """Wait until every predicted copy has left and every page is free again."""
        self.scheduler.enabled = True
        await self.wait_for(self.sources_idle, limit, "ingress sources idle")
        await self.wait_settled(limit)
        self.flush_sinks()
        self.model.check_idle()
        pages = self.geometry.num_pages
        await self.wait_for(lambda: self.free_count() == pages, 4000, f"free_count back at {pages}")
        self.log.info("drained at cycle %d: %s", self.cycle(), self.model.stats)


def _is_high(signal):
    value = signal.value
    return value.is_resolvable and int(value) == 1


def _pauses(rng, ready_share):
    while True:
        yield rng.random() >= ready_share
