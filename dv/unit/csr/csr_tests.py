# Register file unit tests

import logging
import os
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly, RisingEdge, Timer, ValueChange
from cocotb.utils import get_sim_time
from cocotbext.apb import ApbBus, ApbMaster

import csr_model as m

INIT_EDGES = 18
WAIT_LIMIT_PCLK = 6
WAIT_LIMIT_CLK = 8
APPLY_LIMIT_CLK = 256
IRQ_LIMIT_CLK = 4
# Interrupt bits that the register file raises from its event inputs
IRQ_LIST_UNCORRECTABLE = 1
IRQ_LINK_CORRECTED = 4
EDGE_TOLERANCE_PCLK = 4


def read_int(signal):
    return int(signal.value)


class Bench:
    def __init__(self, dut):
        self.dut = dut
        self.build = os.environ["CSR_BUILD"]
        self.clk_ps = int(os.environ.get("CSR_CLK_PS", "2352"))
        self.pclk_ps = int(os.environ.get("CSR_PCLK_PS", "9870"))
        self.log = logging.getLogger("cocotb.csr")
        self.log.setLevel(logging.INFO)
        self.rng = random.Random(cocotb.RANDOM_SEED)
        self.model = m.CsrModel(self.build)
        self.bank_count_w = len(dut.i_bank_free_count) // self.model.banks
        self.counters = {}
        self.counter_log = []
        self.waits = []
        self.wait_current = 0
        self.sweep_starts = 0
        self.sweep_busy_cycles = 0
        self.sweep_busy_length = 0
        self.counter_delay = None
        self.flush_starts = []
        self.inputs = {}

        logging.getLogger("cocotb.apb_master").setLevel(logging.WARNING)
        dut.i_rst_n.value = 0
        dut.i_presetn.value = 0
        dut.apb_psel.value = 0
        dut.apb_penable.value = 0
        dut.apb_pprot.value = 0
        for name in ("i_candidate_use", "i_candidate_valid", "i_link_inject_done", "i_stall", "i_irq_event",
                     "i_link_corrected", "i_link_uncorrectable", "i_link_capture_valid", "i_link_capture",
                     "i_scrub_pass", "i_list_cuts", "i_page_fault_allocs", "i_page_fault_frees",
                     "i_page_fault_valid", "i_page_fault_free", "i_page_fault_page",
                     "i_audit_mismatch", "i_rx_error", "i_tx_aborted", "i_counter_ready", "i_counter_data"):
            getattr(dut, name).value = 0
        self.set_inputs(self.reset_inputs())
        Clock(dut.i_clk, self.clk_ps, unit="ps").start()
        self.pclk = Clock(dut.i_pclk, self.pclk_ps, unit="ps")
        self.pclk.start()
        self.apb = ApbMaster(ApbBus.from_prefix(dut, "apb"), dut.i_pclk)
        self.apb.log.setLevel(logging.WARNING)
        self.apb.timeout_max = 200
        cocotb.start_soon(self._wait_monitor())
        cocotb.start_soon(self._counter_responder())
        cocotb.start_soon(self._command_monitor())

    # Unit inputs
    def reset_inputs(self):
        model = self.model
        return dict(status=0, free_count=model.pages, shared_use=0, uncharged=0, reserved_use=0, bank_awake=0x3,
                    bank_draining=0, bank_light_sleep=0, bank_rebuild=0, link_light_sleep=0,
                    bank_free_count=[model.pages_per_bank] * model.banks, sweep_status=0, audit_allocated=0,
                    flush_status=0, ingress_shared=[0] * model.ports, queue_depth=[0] * model.queues)

    def random_inputs(self):
        model = self.model
        rng = self.rng
        bank_mask = (1 << model.banks) - 1
        return dict(status=rng.getrandbits(4), free_count=rng.randrange(model.pages + 1),
                    shared_use=rng.getrandbits(16), uncharged=rng.getrandbits(16), reserved_use=rng.getrandbits(16),
                    bank_awake=rng.getrandbits(16) & bank_mask, bank_draining=rng.getrandbits(16) & bank_mask,
                    bank_light_sleep=rng.getrandbits(16) & bank_mask, bank_rebuild=rng.getrandbits(16) & bank_mask,
                    link_light_sleep=rng.getrandbits(16) & bank_mask,
                    bank_free_count=[rng.randrange(model.pages_per_bank + 1) for _ in range(model.banks)],
                    sweep_status=rng.getrandbits(32), audit_allocated=rng.getrandbits(16),
                    flush_status=rng.getrandbits(32), ingress_shared=[rng.getrandbits(16) for _ in range(model.ports)],
                    queue_depth=[rng.getrandbits(16) for _ in range(model.queues)])

    def set_inputs(self, values):
        dut = self.dut
        # STATUS.REBUILD shows whether any bank rebuilds its list
        status = values["status"] & ~(1 << 3) | int(values["bank_rebuild"] != 0) << 3
        values = dict(values, status=status)
        # SWEEP_STATUS shows the epoch of STATUS
        epoch = status >> 2 & 1
        values = dict(values, sweep_status=values["sweep_status"] & ~(1 << 3) | epoch << 3)
        self.inputs = values
        dut.i_reclaim_busy.value = status & 1
        dut.i_backlog.value = status >> 1 & 1
        dut.i_epoch.value = status >> 2 & 1
        for name in ("free_count", "shared_use", "uncharged", "reserved_use", "bank_awake", "bank_draining",
                     "bank_light_sleep", "bank_rebuild", "link_light_sleep", "sweep_status", "audit_allocated",
                     "flush_status"):
            getattr(dut, "i_" + name).value = values[name]
        dut.i_bank_free_count.value = pack(values["bank_free_count"], self.bank_count_w)
        dut.i_ingress_shared.value = pack(values["ingress_shared"], 16)
        dut.i_queue_depth.value = pack(values["queue_depth"], 16)

    def input_value(self, source):
        name, _, index = source.partition(":")
        value = self.inputs[name]
        return value[int(index)] if index else value

    # Start and resets
    async def start(self):
        self.log.info("start: %s build, clk %d ps, pclk %d ps", self.build, self.clk_ps, self.pclk_ps)
        await ClockCycles(self.dut.i_clk, 8)
        await FallingEdge(self.dut.i_pclk)
        self.dut.i_presetn.value = 1
        await self.release_core()

    async def release_core(self):
        await FallingEdge(self.dut.i_clk)
        self.dut.i_rst_n.value = 1
        self.model.reset()
        self.counters.clear()
        await ClockCycles(self.dut.i_clk, INIT_EDGES + 2)
        await ClockCycles(self.dut.i_pclk, EDGE_TOLERANCE_PCLK)

    async def core_reset(self, clk_cycles=4):
        await FallingEdge(self.dut.i_clk)
        self.dut.i_rst_n.value = 0
        await ClockCycles(self.dut.i_clk, clk_cycles)
        await self.release_core()

    # Register access
    async def read(self, address, error=False):
        data = await self.apb.read(address, error_expected=error)
        return int.from_bytes(data, "little")

    async def write(self, address, data, strobe=0xF, error=False):
        await self.apb.write(address, data, strb=strobe, error_expected=error)

    async def check_read(self, address, what=""):
        value = await self.read(address)
        expected = self.model.expected_read(address, self.input_value, self.counters)
        assert value == expected, (f"{what}{self.model.map[address].name} at 0x{address:04x} reads "
                                   f"0x{value:08x}, expected 0x{expected:08x}")
        return value

    async def model_write(self, address, data, strobe=0xF):
        locked = bool(self.model.status & (m.BUSY | m.PENDING))
        error = self.model.write(address, data, strobe, locked)
        await self.write(address, data, strobe, error=error)

    async def wait_commit_idle(self, limit=64):
        for _ in range(limit):
            status = await self.read(m.COMMIT_STATUS)
            if not status & m.BUSY:
                return status
        raise AssertionError("commit still busy")

    # Monitors
    async def _wait_monitor(self):
        dut = self.dut
        while True:
            await FallingEdge(dut.i_pclk)
            if dut.apb_psel.value == 1 and dut.apb_penable.value == 1:
                if dut.apb_pready.value == 1:
                    self.waits.append((self.wait_current, int(dut.apb_pslverr.value)))
                    self.wait_current = 0
                else:
                    self.wait_current += 1
            elif dut.i_presetn.value == 0:
                self.wait_current = 0

    def wait_limit(self):
        return WAIT_LIMIT_PCLK + (WAIT_LIMIT_CLK * self.clk_ps + self.pclk_ps - 1) // self.pclk_ps

    def check_waits(self, since=0):
        waits = self.waits[since:]
        mapped = [wait for wait, error in waits]
        worst = max(mapped, default=0)
        self.log.info("wait states: %d transfers, worst %d pclk cycles, limit %d", len(waits), worst,
                      self.wait_limit())
        assert worst <= self.wait_limit(), f"a transfer waited {worst} pclk cycles"
        return worst

    async def _counter_responder(self):
        dut = self.dut
        delay = None
        while True:
            await FallingEdge(dut.i_clk)
            if dut.i_counter_ready.value == 1:
                address = read_int(dut.o_counter_addr)
                clear = read_int(dut.o_counter_clear)
                self.counter_log.append((address, clear))
                if clear:
                    self.counters[address] = 0
                dut.i_counter_ready.value = 0
                delay = None
                continue
            if dut.o_counter_valid.value == 1:
                if delay is None:
                    delay = self.rng.randrange(3) if self.counter_delay is None else self.counter_delay
                if delay == 0:
                    address = read_int(dut.o_counter_addr)
                    dut.i_counter_data.value = self.counters.get(address, 0)
                    dut.i_counter_ready.value = 1
                else:
                    delay -= 1

    async def _command_monitor(self):
        dut = self.dut
        while True:
            await FallingEdge(dut.i_clk)
            # Hold SWEEP_STATUS.BUSY from the cycle after a start, as the audit does
            if self.sweep_busy_cycles:
                self.sweep_busy_cycles -= 1
                status = self.inputs["sweep_status"] & ~1
                dut.i_sweep_status.value = status | int(self.sweep_busy_cycles > 0)
            if dut.o_sweep_start.value == 1:
                self.sweep_starts += 1
                if self.sweep_busy_length:
                    self.sweep_busy_cycles = self.sweep_busy_length + 1
            if dut.o_flush_start.value == 1:
                self.flush_starts.append(read_int(dut.o_flush_queue))

    async def pulse(self, signal, cycles=1, value=1):
        await FallingEdge(self.dut.i_clk)
        signal.value = value
        await ClockCycles(self.dut.i_clk, cycles, rising=False)
        signal.value = 0


def pack(values, width):
    total = 0
    for index, value in enumerate(values):
        total |= value << (width * index)
    return total


class RawApb:
    """Drives one APB transfer by hand, so a test can reset the slave in the middle of it."""

    def __init__(self, dut):
        self.dut = dut

    def idle(self):
        dut = self.dut
        dut.apb_psel.value = 0
        dut.apb_penable.value = 0
        dut.apb_pwrite.value = 0
        dut.apb_paddr.value = 0
        dut.apb_pwdata.value = 0
        dut.apb_pstrb.value = 0

    def setup(self, address, write, data=0, strobe=0xF):
        dut = self.dut
        dut.apb_psel.value = 1
        dut.apb_penable.value = 0
        dut.apb_paddr.value = address
        dut.apb_pwrite.value = int(write)
        dut.apb_pwdata.value = data
        dut.apb_pstrb.value = strobe if write else 0

    async def transfer(self, address, write, data=0, strobe=0xF, limit=400):
        dut = self.dut
        await RisingEdge(dut.i_pclk)
        self.setup(address, write, data, strobe)
        await RisingEdge(dut.i_pclk)
        dut.apb_penable.value = 1
        result = None
        for _ in range(limit):
            await FallingEdge(dut.i_pclk)
            if dut.i_presetn.value == 0:
                result = "abandoned"
                break
            if dut.apb_pready.value == 1:
                result = (int(dut.apb_pslverr.value), read_int(dut.apb_prdata))
                break
        await RisingEdge(dut.i_pclk)
        self.idle()
        assert result is not None, f"transfer to 0x{address:04x} did not end within {limit} pclk cycles"
        return result


# Tests
@cocotb.test()
async def reset_values(dut):
    bench = Bench(dut)
    await bench.start()
    model = bench.model
    bench.log.info("reset values: reading all %d mapped registers", len(model.map))
    for address in sorted(model.map):
        await bench.check_read(address, "reset value: ")
    assert read_int(dut.o_shared_limit) == model.pages - m.COMMIT_MARGIN
    assert read_int(dut.o_sweep_timeout) == 0x00100000
    assert read_int(dut.o_scrub_interval) == 0x0400
    assert read_int(dut.o_link_inject) == 0
    assert read_int(dut.o_irq) == 0
    bench.check_waits()


@cocotb.test()
async def address_decode(dut):
    bench = Bench(dut)
    await bench.start()
    model = bench.model
    count = len(bench.waits)
    bench.log.info("address decode: reading every word address")
    for address in range(0, 0x10000, 4):
        if model.mapped(address):
            continue
        value = await bench.read(address, error=True)
        assert value == 0, f"unmapped read of 0x{address:04x} returned 0x{value:08x}"
    bench.log.info("address decode: unaligned accesses and writes to unmapped addresses")
    for address in sorted(model.map)[::7]:
        for offset in (1, 2, 3):
            value = await bench.read(address + offset, error=True)
            assert value == 0
            await bench.write(address + offset, 0xFFFFFFFF, error=True)
    for _ in range(400):
        address = bench.rng.randrange(0, 0x10000, 4)
        if not model.mapped(address):
            await bench.write(address, 0xFFFFFFFF, error=True)
    errors = [wait for wait, error in bench.waits[count:] if error]
    assert errors and not any(errors), "an error response took a wait state"
    bench.log.info("address decode: %d error responses, all without a wait state", len(errors))
    for address in sorted(model.map):
        if model.map[address].kind != "C48":
            await bench.check_read(address, "after unmapped writes: ")
    assert not any(clear for _, clear in bench.counter_log), "an unmapped write cleared a counter"


@cocotb.test()
async def access_types(dut):
    bench = Bench(dut)
    await bench.start()
    model = bench.model
    rng = bench.rng

    bench.log.info("access types: read-write registers with random strobes")
    rw = [a for a, r in model.map.items() if r.kind == "RW"]
    for address in rng.sample(rw, min(len(rw), 60)) + [m.IRQ_ENABLE, m.LINK_INJECT, m.SWEEP_TIMEOUT]:
        for _ in range(3):
            await bench.model_write(address, rng.getrandbits(32), rng.getrandbits(4))
            await bench.check_read(address)
    assert read_int(dut.o_sweep_timeout) == model.values[m.SWEEP_TIMEOUT]

    bench.log.info("access types: writes to read-only registers are ignored")
    for address in [0x0000, 0x0004, 0x000C, 0x0010, 0x0014, 0x0100, 0x0140, 0x0208, 0x0284, 0x3020, 0x3200,
                    m.PORT_COUNTERS + 0x14, m.QUEUE_COUNTERS + 0x50]:
        await bench.write(address, 0xFFFFFFFF)
        await bench.check_read(address)

    bench.log.info("access types: read-only registers follow their inputs")
    for _ in range(3):
        bench.set_inputs(bench.random_inputs())
        await ClockCycles(dut.i_clk, 2)
        for address, reg in model.map.items():
            if reg.kind == "IN":
                await bench.check_read(address)
    bench.set_inputs(bench.reset_inputs())

    bench.log.info("access types: write-only commands")
    for address in (m.COMMIT, m.IRQ_SET, m.SWEEP_CTRL, m.FLUSH_CTRL):
        assert await bench.read(address) == 0
    await bench.write(m.SWEEP_CTRL, 1, strobe=0xE)
    await bench.write(m.SWEEP_CTRL, 1)
    await ClockCycles(dut.i_clk, 4)
    assert bench.sweep_starts == 1, f"{bench.sweep_starts} sweep starts"
    queue = model.queues - 1
    await bench.model_write(m.FLUSH_CTRL, (1 << 31) | queue)
    await bench.model_write(m.FLUSH_CTRL, (1 << 31) | queue, strobe=0x7)
    await ClockCycles(dut.i_clk, 4)
    assert bench.flush_starts == [queue], f"flush starts {bench.flush_starts}"
    await bench.model_write(m.FLUSH_CTRL, (1 << 31) | model.queues)
    await bench.check_read(m.FLUSH_STATUS)
    await bench.model_write(m.FLUSH_CTRL, (1 << 31) | 3, strobe=0x8)
    await ClockCycles(dut.i_clk, 4)
    assert bench.flush_starts == [queue, 0], f"flush starts {bench.flush_starts}"
    await bench.check_read(m.FLUSH_STATUS)

    bench.log.info("access types: W1C and WC registers")
    await bench.model_write(m.IRQ_SET, 0x00F0F0F0)
    await bench.check_read(m.IRQ_STATUS)
    await bench.model_write(m.IRQ_STATUS, 0x0000FF30, strobe=0x1)
    await bench.check_read(m.IRQ_STATUS)
    await bench.model_write(m.IRQ_STATUS, 0xFFFF)
    await bench.pulse(dut.i_audit_mismatch)
    model.values[m.AUDIT_STATUS] = 1
    await bench.check_read(m.AUDIT_STATUS)
    await bench.model_write(m.AUDIT_STATUS, 1, strobe=0x2)
    await bench.check_read(m.AUDIT_STATUS)
    await bench.model_write(m.AUDIT_STATUS, 1)
    await bench.check_read(m.AUDIT_STATUS)

    # Banks and sources that report in the same cycle count one each
    counted = {m.LINK_CORRECTED: (dut.i_link_corrected, model.banks),
               m.LINK_UNCORRECTABLE: (dut.i_link_uncorrectable, model.banks), m.SCRUB_PASSES: (dut.i_scrub_pass, 1),
               m.LIST_CUTS: (dut.i_list_cuts, model.banks), m.STALL_CYCLES: (dut.i_stall, 1)}
    for address, (signal, most) in counted.items():
        count = rng.randrange(3, 300)
        events = rng.randrange(1, most + 1)
        await bench.pulse(signal, cycles=count, value=events)
        model.values[address] = count * events
        # Corrected links, cut lists and stalls also raise their interrupts
        raised = {m.LINK_CORRECTED: IRQ_LINK_CORRECTED, m.LIST_CUTS: IRQ_LIST_UNCORRECTABLE,
                  m.STALL_CYCLES: m.IRQ_PAGE_STALL}
        if address in raised:
            model.values[m.IRQ_STATUS] |= 1 << raised[address]
        await bench.check_read(address)
        await bench.model_write(address, 0, strobe=0x1)
        await bench.check_read(address)
        await bench.model_write(address, 0)
        await bench.check_read(address)

    bench.log.info("access types: page faults and captures through a burst")
    page_mask = (1 << len(dut.i_page_fault_page)) - 1
    burst = [(2, 1, 0x1234, False), (0, 1, 0x0777, True), (3, 0, 0x0042, False), (1, 1, 0x0011, False)]
    await FallingEdge(dut.i_clk)
    for allocs, frees, page, free in burst:
        dut.i_page_fault_allocs.value = allocs
        dut.i_page_fault_frees.value = frees
        dut.i_page_fault_valid.value = 1
        dut.i_page_fault_free.value = int(free)
        dut.i_page_fault_page.value = page & page_mask
        await FallingEdge(dut.i_clk)
    for name in ("i_page_fault_allocs", "i_page_fault_frees", "i_page_fault_valid", "i_page_fault_free"):
        getattr(dut, name).value = 0
    model.values[m.PAGE_FAULTS] = (3 << 16) | 6
    model.values[m.PAGE_CAPTURE] = (1 << 31) | (0x1234 & page_mask)
    await bench.check_read(m.PAGE_FAULTS)
    await bench.check_read(m.PAGE_CAPTURE)
    await bench.model_write(m.PAGE_CAPTURE, 0)
    dut.i_page_fault_free.value = 1
    dut.i_page_fault_page.value = 0x11
    await bench.pulse(dut.i_page_fault_valid, cycles=3)
    dut.i_page_fault_free.value = 0
    model.values[m.PAGE_CAPTURE] = (1 << 31) | (1 << 30) | 0x11
    await bench.check_read(m.PAGE_CAPTURE)
    dut.i_link_capture.value = 0xFFFFFFFF
    await bench.pulse(dut.i_link_capture_valid)
    dut.i_link_capture.value = 0x00050042
    await bench.pulse(dut.i_link_capture_valid)
    model.values[m.LINK_CAPTURE] = 0xC007FFFF
    await bench.check_read(m.LINK_CAPTURE)
    await bench.model_write(m.LINK_CAPTURE, 0, strobe=0x8)
    await bench.pulse(dut.i_link_capture_valid)
    model.values[m.LINK_CAPTURE] = 0x80050042
    await bench.check_read(m.LINK_CAPTURE)

    bench.log.info("access types: the block clears LINK_INJECT.ARM")
    await bench.model_write(m.LINK_INJECT, 0x80031234)
    assert read_int(dut.o_link_inject) == 0x80031234
    await bench.pulse(dut.i_link_inject_done)
    model.values[m.LINK_INJECT] = 0x00031234
    await bench.check_read(m.LINK_INJECT)
    bench.check_waits()


@cocotb.test()
async def commit_refusals(dut):
    bench = Bench(dut)
    await bench.start()
    model = bench.model
    scheduled_queue = model.classes - 1
    best_effort_queue = 0
    cases = [
        ("R_POOL", m.R_POOL, [(m.RESERVATION + 4 * scheduled_queue, 600)]),
        ("R_POOL by the sum", m.R_POOL, [(m.SHARED_SIZE, 0)] +
         [(m.RESERVATION + 4 * (c + model.classes * p), model.pages // (2 * model.ports) + 1)
          for p in range(model.ports) for c in (model.classes - 2, model.classes - 1)]),
        ("R_RESERVE", m.R_RESERVE, [(m.SHARED_SIZE, 1000), (m.RESERVATION + 4 * best_effort_queue, 1)]),
        ("R_ALPHA green", m.R_ALPHA, [(m.CLASS_PROFILE + 4, 0xE40)]),
        ("R_ALPHA yellow", m.R_ALPHA, [(m.CLASS_PROFILE + 4, 0x900)]),
        ("R_PORT length", m.R_PORT, [(m.PORT + 4 * (model.ports - 1), 0x00040000)]),
        ("R_PORT speed", m.R_PORT, [(m.PORT, 0x00053FFF)]),
        ("R_POWER min awake low", m.R_POWER, [(m.MIN_AWAKE, 1)]),
        ("R_POWER min awake high", m.R_POWER, [(m.MIN_AWAKE, model.banks + 1)]),
        ("R_POWER marks", m.R_POWER, [(m.DRAIN_MARK, 0x100)]),
        ("R_POWER pressure", m.R_POWER, [(m.PRESSURE, 0x000F0010)]),
        ("R_POWER reclaim share", m.R_POWER, [(m.RECLAIM_SHARE, 0)]),
        ("all reasons", m.R_POOL | m.R_RESERVE | m.R_ALPHA | m.R_PORT | m.R_POWER,
         [(m.SHARED_SIZE, model.pages), (m.RESERVATION + 4, 5), (m.CLASS_PROFILE, 0x700), (m.PORT, 0),
          (m.RECLAIM_SHARE, 0)]),
    ]
    for name, reason, writes in cases:
        bench.log.info("commit refusal: %s", name)
        saved = {address: model.values[address] for address, _ in writes}
        for address, value in writes:
            await bench.model_write(address, value)
        assert model.commit_reasons() == reason, f"model gives 0x{model.commit_reasons():x} for {name}"
        await bench.model_write(m.IRQ_STATUS, 0xFFFF)
        await bench.write(m.COMMIT, 1)
        status = await bench.wait_commit_idle()
        assert status == m.REFUSED | reason | (model.applied << 16), f"{name}: COMMIT_STATUS 0x{status:08x}"
        model.status = m.REFUSED | reason
        model.values[m.IRQ_STATUS] |= 1 << m.IRQ_COMMIT_REFUSED
        await bench.check_read(m.IRQ_STATUS)
        for address, _ in writes:
            await bench.check_read(address + m.ACTIVE_OFFSET, f"{name}: ")
        for address, value in saved.items():
            await bench.model_write(address, value)

    bench.log.info("commit: a valid commit applies within %d cycles", APPLY_LIMIT_CLK)
    await bench.model_write(m.RESERVATION + 4 * scheduled_queue, 100)
    await bench.model_write(m.SHARED_SIZE, model.pages - 512 - 100 - 3)
    await bench.model_write(m.INGRESS_LIMIT + 4, 0x1234)
    await bench.model_write(m.SCRUB_INTERVAL, 0x77)
    await bench.model_write(m.MIN_AWAKE, 3)
    await bench.model_write(m.CLASS_PROFILE + 4 * 2, 0x231)
    await bench.model_write(m.PORT + 4, 0x00021000)
    await bench.model_write(m.IRQ_STATUS, 0xFFFF)
    assert model.commit_reasons() == 0
    # The size is lowered, so the commit waits for the candidate use, which already fits
    dut.i_candidate_use.value = 0
    dut.i_candidate_valid.value = 1
    start_cycle = await commit_and_time(bench)
    assert start_cycle <= APPLY_LIMIT_CLK, f"commit applied after {start_cycle} cycles"
    bench.log.info("commit: applied %d core cycles after the APPLY write ended", start_cycle)
    model.apply_commit()
    model.status = 0
    model.values[m.IRQ_STATUS] |= 1 << m.IRQ_COMMIT_APPLIED
    await bench.check_read(m.COMMIT_STATUS)
    await bench.check_read(m.IRQ_STATUS)
    for address in model.shadow_offsets():
        await bench.check_read(address + m.ACTIVE_OFFSET, "after apply: ")
    assert read_int(dut.o_scrub_interval) == 0x77
    assert read_int(dut.o_shared_limit) == model.values[m.SHARED_SIZE + m.ACTIVE_OFFSET]
    scheduled = read_int(dut.o_settings) >> (len(dut.o_settings) - model.classes)
    assert scheduled == (0xC4 if model.classes == 8 else scheduled), f"scheduled classes 0x{scheduled:x}"
    reservations = read_int(dut.o_candidate_reservation)
    assert (reservations >> (16 * scheduled_queue)) & 0xFFFF == 100
    bench.check_waits()


async def commit_and_time(bench):
    """Write APPLY and return the core cycles from the end of the write to the change of the active copy."""
    dut = bench.dut
    before = read_int(dut.o_admit_settings), read_int(dut.o_power_settings), read_int(dut.o_scrub_interval)
    await bench.write(m.COMMIT, 1)
    for cycle in range(APPLY_LIMIT_CLK * 2):
        now = read_int(dut.o_admit_settings), read_int(dut.o_power_settings), read_int(dut.o_scrub_interval)
        if now != before:
            return cycle
        await FallingEdge(dut.i_clk)
    raise AssertionError("commit never applied")


@cocotb.test()
async def pending_commit(dut):
    bench = Bench(dut)
    await bench.start()
    model = bench.model
    old_size = model.values[m.SHARED_SIZE]
    new_size = old_size - 1000

    for ending in ("cancel", "use falls"):
        bench.log.info("pending commit: lower SHARED_SIZE, then %s", ending)
        dut.i_candidate_use.value = new_size + 1
        dut.i_candidate_valid.value = 1
        await bench.model_write(m.SHARED_SIZE, new_size)
        await bench.model_write(m.IRQ_STATUS, 0xFFFF)
        await bench.write(m.COMMIT, 1)
        status = await bench.wait_commit_idle()
        model.status = m.PENDING
        assert status == model.commit_status(), f"COMMIT_STATUS 0x{status:08x}"
        assert read_int(dut.o_shared_limit) == new_size, "pending commit does not admit under the new size"
        await bench.check_read(m.SHARED_SIZE + m.ACTIVE_OFFSET)

        bench.log.info("pending commit: shadow writes end with PSLVERR, APPLY is refused with R_BUSY")
        await bench.model_write(m.RESERVATION, 7)
        await bench.model_write(m.CLASS_PROFILE, 0x003, strobe=0x1)
        await bench.check_read(m.RESERVATION)
        await bench.write(m.COMMIT, 1)
        model.status = m.PENDING | m.REFUSED | m.R_BUSY
        model.values[m.IRQ_STATUS] |= 1 << m.IRQ_COMMIT_REFUSED
        await bench.check_read(m.COMMIT_STATUS)
        await bench.check_read(m.IRQ_STATUS)

        if ending == "cancel":
            await bench.write(m.COMMIT, 2)
            model.status = m.REFUSED | m.R_BUSY
            await bench.check_read(m.COMMIT_STATUS)
            assert read_int(dut.o_shared_limit) == old_size, "cancel did not restore the shared size"
            await bench.check_read(m.SHARED_SIZE + m.ACTIVE_OFFSET)
            await bench.model_write(m.SHARED_SIZE, old_size)
        else:
            dut.i_candidate_valid.value = 0
            dut.i_candidate_use.value = new_size - 5
            await ClockCycles(dut.i_clk, 20)
            await bench.check_read(m.COMMIT_STATUS)
            dut.i_candidate_valid.value = 1
            await ClockCycles(dut.i_clk, 4)
            model.apply_commit()
            model.status = m.REFUSED | m.R_BUSY
            model.values[m.IRQ_STATUS] |= 1 << m.IRQ_COMMIT_APPLIED
            await bench.check_read(m.COMMIT_STATUS)
            await bench.check_read(m.IRQ_STATUS)
            await bench.check_read(m.SHARED_SIZE + m.ACTIVE_OFFSET)
            assert read_int(dut.o_shared_limit) == new_size

    bench.log.info("pending commit: raising the size again applies at once")
    await bench.model_write(m.SHARED_SIZE, old_size)
    await bench.write(m.COMMIT, 1)
    await bench.wait_commit_idle()
    model.apply_commit()
    model.status = 0
    await bench.check_read(m.COMMIT_STATUS)
    assert read_int(dut.o_shared_limit) == old_size
    bench.check_waits()


def admit_reservation(dut, queue):
    """Reservation of a queue that admission is given, from the low end of o_admit_settings."""
    return read_int(dut.o_admit_settings) >> (16 * queue) & 0xFFFF


@cocotb.test()
async def pending_reservation_move(dut):
    bench = Bench(dut)
    await bench.start()
    model = bench.model
    moved_from = model.classes - 1
    moved_to = 2 * model.classes - 1
    reserved = 100
    size = model.values[m.SHARED_SIZE] - reserved

    bench.log.info("reservation move: reserve %d on queue %d, which lowers SHARED_SIZE and fits", reserved, moved_from)
    dut.i_candidate_use.value = 0
    dut.i_candidate_valid.value = 1
    await bench.model_write(m.RESERVATION + 4 * moved_from, reserved)
    await bench.model_write(m.SHARED_SIZE, size)
    await bench.write(m.COMMIT, 1)
    for _ in range(64):
        if not await bench.read(m.COMMIT_STATUS) & (m.BUSY | m.PENDING):
            break
    model.apply_commit()
    model.status = 0
    model.values[m.IRQ_STATUS] |= 1 << m.IRQ_COMMIT_APPLIED
    await bench.check_read(m.COMMIT_STATUS)
    assert admit_reservation(dut, moved_from) == reserved

    for ending in ("cancel", "use falls"):
        bench.log.info("reservation move: queue %d to queue %d with SHARED_SIZE kept, then %s", moved_from, moved_to,
                       ending)
        dut.i_candidate_use.value = size
        dut.i_candidate_valid.value = 0
        await bench.model_write(m.RESERVATION + 4 * moved_from, 0)
        await bench.model_write(m.RESERVATION + 4 * moved_to, reserved)
        assert model.lowers() and not model.lowers_shared()
        await bench.write(m.COMMIT, 1)
        status = await bench.wait_commit_idle()
        model.status = m.PENDING
        assert status == model.commit_status(), f"COMMIT_STATUS 0x{status:08x}"
        assert admit_reservation(dut, moved_from) == 0, "queue losing its reservation still admits under it"
        assert admit_reservation(dut, moved_to) == 0, "queue gaining a reservation admits under it while pending"
        assert read_int(dut.o_shared_limit) == size, "shared limit moved by a commit that keeps SHARED_SIZE"
        await bench.check_read(m.RESERVATION + 4 * moved_from + m.ACTIVE_OFFSET)
        await bench.check_read(m.RESERVATION + 4 * moved_to + m.ACTIVE_OFFSET)

        if ending == "cancel":
            await bench.write(m.COMMIT, 2)
            model.status = 0
            await bench.check_read(m.COMMIT_STATUS)
            assert admit_reservation(dut, moved_from) == reserved, "cancel did not restore the reservation"
            await bench.model_write(m.RESERVATION + 4 * moved_from, reserved)
            await bench.model_write(m.RESERVATION + 4 * moved_to, 0)
            continue

        # The first report after the check may come from a pass begun before the APPLY, so it applies nothing
        await FallingEdge(dut.i_clk)
        dut.i_candidate_valid.value = 1
        await FallingEdge(dut.i_clk)
        dut.i_candidate_valid.value = 0
        await ClockCycles(dut.i_clk, 20)
        await bench.check_read(m.COMMIT_STATUS)
        await FallingEdge(dut.i_clk)
        dut.i_candidate_valid.value = 1
        await ClockCycles(dut.i_clk, 4)
        model.apply_commit()
        model.status = 0
        model.values[m.IRQ_STATUS] |= 1 << m.IRQ_COMMIT_APPLIED
        await bench.check_read(m.COMMIT_STATUS)
        await bench.check_read(m.RESERVATION + 4 * moved_to + m.ACTIVE_OFFSET)
        assert admit_reservation(dut, moved_from) == 0
        assert admit_reservation(dut, moved_to) == reserved
    bench.check_waits()


@cocotb.test()
async def interrupts(dut):
    bench = Bench(dut)
    await bench.start()
    model = bench.model

    async def irq_edges(limit=16):
        for edge in range(1, limit + 1):
            await FallingEdge(dut.i_clk)
            if dut.o_irq.value == 1:
                return edge
        return None

    bench.log.info("interrupts: each event bit, enabled and not")
    for bit in range(16):
        await bench.model_write(m.IRQ_ENABLE, 1 << bit)
        await bench.model_write(m.IRQ_STATUS, 0xFFFF)
        await FallingEdge(dut.i_clk)
        if bit == m.IRQ_PAGE_STALL:
            dut.i_stall.value = 1
        else:
            dut.i_irq_event.value = 1 << bit
        edges = await irq_edges()
        dut.i_stall.value = 0
        dut.i_irq_event.value = 0
        if bit in (m.IRQ_COMMIT_REFUSED, m.IRQ_COMMIT_APPLIED):
            assert edges is None, f"event input bit {bit} raised an internal interrupt"
            await bench.check_read(m.IRQ_STATUS)
            continue
        assert edges is not None and edges <= IRQ_LIMIT_CLK, f"o_irq after {edges} cycles for bit {bit}"
        model.values[m.IRQ_STATUS] = 1 << bit
        if bit == m.IRQ_PAGE_STALL:
            model.values[m.STALL_CYCLES] = 1
        await bench.check_read(m.IRQ_STATUS)
        await bench.model_write(m.IRQ_STATUS, 1 << bit)
        await ClockCycles(dut.i_clk, IRQ_LIMIT_CLK, rising=False)
        assert dut.o_irq.value == 0, "o_irq stayed high after the clear"

    bench.log.info("interrupts: an event without its enable keeps o_irq low")
    await bench.model_write(m.IRQ_ENABLE, 0xFFFE)
    await bench.pulse(dut.i_irq_event, value=1)
    model.values[m.IRQ_STATUS] |= 1
    await ClockCycles(dut.i_clk, 8)
    assert dut.o_irq.value == 0
    await bench.model_write(m.IRQ_ENABLE, 0x0001, strobe=0x1)
    await ClockCycles(dut.i_clk, IRQ_LIMIT_CLK, rising=False)
    assert dut.o_irq.value == 1, "o_irq did not follow the enable"
    await bench.model_write(m.IRQ_ENABLE, 0)
    await ClockCycles(dut.i_clk, IRQ_LIMIT_CLK, rising=False)
    assert dut.o_irq.value == 0

    bench.log.info("interrupts: IRQ_SET by byte lane")
    await bench.model_write(m.IRQ_SET, 0xA5A5, strobe=0x2)
    await bench.check_read(m.IRQ_STATUS)
    await bench.model_write(m.IRQ_ENABLE, 0xA500)
    await ClockCycles(dut.i_clk, IRQ_LIMIT_CLK, rising=False)
    assert dut.o_irq.value == 1

    bench.log.info("interrupts: a core reset clears status and enables and holds o_irq low")
    await FallingEdge(dut.i_clk)
    dut.i_rst_n.value = 0
    await Timer(1, unit="ps")
    assert dut.o_irq.value == 0, "o_irq high during core reset"
    await ClockCycles(dut.i_clk, 3)
    await bench.release_core()
    await bench.check_read(m.IRQ_STATUS)
    await bench.check_read(m.IRQ_ENABLE)
    bench.check_waits()


@cocotb.test()
async def counters(dut):
    bench = Bench(dut)
    await bench.start()
    model = bench.model
    rng = bench.rng

    bench.log.info("counters: 48-bit low word latches the high word")
    addresses = [m.QUEUE_COUNTERS + 0x80 * q + 8 * w for q in (0, model.queues - 1) for w in range(10)]
    addresses += [m.BANK_COUNTERS + 0x20 * b + 8 * w for b in (0, model.banks - 1) for w in range(4)]
    addresses += [m.LINK_COUNTERS + 0x8 * b for b in range(model.banks)]
    for address in addresses:
        bench.counters[address] = rng.getrandbits(48)
    for address in addresses:
        await bench.check_read(address)
        await bench.check_read(address + 4)
    first, second = addresses[0], addresses[1]
    await bench.check_read(first)
    await bench.check_read(second)
    await bench.check_read(first + 4, "hold replaced by the second low read: ")

    bench.log.info("counters: a low-word write clears, a high-word write is ignored")
    count = len(bench.counter_log)
    await bench.write(second + 4, 0xFFFFFFFF)
    assert len(bench.counter_log) == count, "a high-word write reached the counter"
    await bench.write(second, 0, strobe=0)
    assert len(bench.counter_log) == count, "a write without strobes cleared a counter"
    await bench.write(second, 0, strobe=0x1)
    await ClockCycles(dut.i_clk, 2)
    assert bench.counter_log[count:] == [(second, 1)], f"counter accesses {bench.counter_log[count:]}"
    await bench.check_read(second)
    await bench.check_read(second + 4)

    bench.log.info("counters: per-port counters count, clear and saturate")
    signals = [(dut.i_rx_error, bit) for bit in range(4)] + [(dut.i_tx_aborted, None)]
    expected = {}
    for port in range(model.ports):
        for index, (signal, bit) in enumerate(signals):
            times = rng.randrange(0, 5)
            for _ in range(times):
                if bit is None:
                    await bench.pulse(signal, value=1 << port)
                else:
                    await bench.pulse(signal, value=1 << (4 * port + bit))
            expected[(port, index)] = times
    for (port, index), times in expected.items():
        address = m.PORT_COUNTERS + 0x20 * port + 4 * index
        model.values[address] = times
        await bench.check_read(address)
    address = m.PORT_COUNTERS + 0x20 * (model.ports - 1) + 4 * 4
    await bench.model_write(address, 0)
    await bench.check_read(address)

    counter = dut.u_csr.u_regs.port_count_r
    width = 32 * 5
    for port, index in ((0, 0), (model.ports - 1, 4)):
        bench.log.info("counters: port %d counter %d saturates", port, index)
        await FallingEdge(dut.i_clk)
        value = read_int(counter)
        shift = width * port + 32 * index
        value = (value & ~(0xFFFFFFFF << shift)) | (0xFFFFFFFD << shift)
        counter.value = value
        signal, bit = signals[index]
        pulse_value = 1 << port if bit is None else 1 << (4 * port + bit)
        await bench.pulse(signal, cycles=5, value=pulse_value)
        address = m.PORT_COUNTERS + 0x20 * port + 4 * index
        model.values[address] = 0xFFFFFFFF
        await bench.check_read(address)
        await bench.model_write(address, 0, strobe=0x3)
        await bench.check_read(address)
    bench.check_waits()


@cocotb.test()
async def port_counters_kept(dut):
    bench = Bench(dut)
    await bench.start()
    model = bench.model
    port_words = 5

    # Give every per-port counter its own count
    bench.log.info("port counters: counting events on %d ports", model.ports)
    for port in range(model.ports):
        for index in range(port_words):
            times = 1 + (port + 2 * index) % 4
            value = 1 << port if index == 4 else 1 << (4 * port + index)
            signal = dut.i_tx_aborted if index == 4 else dut.i_rx_error
            for _ in range(times):
                await bench.pulse(signal, value=value)
            model.values[m.PORT_COUNTERS + 0x20 * port + 4 * index] = times
    port_addresses = [m.PORT_COUNTERS + 0x20 * port + 4 * index for port in range(model.ports)
                      for index in range(port_words)]

    async def check_all(after):
        for address in port_addresses:
            await bench.check_read(address, f"after {after}: ")

    await check_all("counting")

    # Writes to registers of every other kind leave the per-port counters alone
    last = model.ports - 1
    writes = [
        ("IRQ_ENABLE", m.IRQ_ENABLE, 0x00FF, 0xF),
        ("IRQ_SET", m.IRQ_SET, 0x0001, 0xF),
        ("IRQ_STATUS", m.IRQ_STATUS, 0xFFFF, 0xF),
        ("SWEEP_TIMEOUT", m.SWEEP_TIMEOUT, 0x00200000, 0xF),
        ("LINK_INJECT", m.LINK_INJECT, 0x1234, 0xF),
        ("SHARED_SIZE", m.SHARED_SIZE, 0x0100, 0xF),
        ("RESERVATION", m.RESERVATION + 4 * (model.queues - 1), 0x10, 0xF),
        ("INGRESS_LIMIT", m.INGRESS_LIMIT + 4 * last, 0x40, 0xF),
        ("COMMIT without a command", m.COMMIT, 0, 0xF),
        ("STALL_CYCLES", m.STALL_CYCLES, 0xFFFFFFFF, 0xF),
        ("LINK_CORRECTED", m.LINK_CORRECTED, 0xFFFFFFFF, 0xF),
        ("PAGE_FAULTS", m.PAGE_FAULTS, 0xFFFFFFFF, 0xF),
        ("a queue counter low word", m.QUEUE_COUNTERS + 0x80 * 2 + 0x08, 0, 0xF),
        ("a queue counter high word", m.QUEUE_COUNTERS + 0x80 * 2 + 0x0C, 0, 0xF),
        ("a bank counter low word", m.BANK_COUNTERS + 0x20 + 0x10, 0, 0xF),
        ("INGRESS_SHARED", m.PORT_COUNTERS + 0x20 * last + 0x14, 0xFFFFFFFF, 0xF),
        ("a port counter with no strobe", m.PORT_COUNTERS + 0x20 * last + 0x04, 0xFFFFFFFF, 0x0),
        ("FLUSH_CTRL without START", m.FLUSH_CTRL, 0x3, 0xF),
        ("SWEEP_CTRL without START", m.SWEEP_CTRL, 0x0, 0xF),
    ]
    for name, address, data, strobe in writes:
        bench.log.info("port counters: write to %s at 0x%04x", name, address)
        await bench.model_write(address, data, strobe)
        await ClockCycles(dut.i_clk, 4)
        await check_all(f"a write to {name}")

    # A clear of one counter clears that counter alone
    for port, index in ((0, 2), (last, 4), (last, 0)):
        address = m.PORT_COUNTERS + 0x20 * port + 4 * index
        bench.log.info("port counters: clear of 0x%04x alone", address)
        await bench.model_write(address, 0)
        await ClockCycles(dut.i_clk, 4)
        await check_all(f"the clear of 0x{address:04x}")
    bench.check_waits()


@cocotb.test()
async def apb_reset_mid_access(dut):
    bench = Bench(dut)
    await bench.start()
    model = bench.model
    raw = RawApb(dut)
    rng = bench.rng
    target = m.SHARED_SIZE
    counter = m.QUEUE_COUNTERS + 8

    bench.log.info("APB reset: abandon writes and reads at every point of the handshake")
    for trial in range(40):
        old = model.values[target]
        new = rng.getrandbits(16)
        write = trial % 2 == 0
        clears = sum(1 for _, clear in bench.counter_log if clear)
        address = target if trial % 4 != 1 else counter
        task = cocotb.start_soon(raw.transfer(address, write, new))
        await Timer(rng.randrange(bench.pclk_ps, 8 * bench.pclk_ps + 8 * bench.clk_ps), unit="ps")
        dut.i_presetn.value = 0
        await ClockCycles(dut.i_pclk, rng.randrange(1, 4))
        await FallingEdge(dut.i_pclk)
        dut.i_presetn.value = 1
        result = await task
        if write and address == target:
            value = await bench.read(target)
            assert value in (old, new), f"abandoned write left 0x{value:04x}, not 0x{old:04x} or 0x{new:04x}"
            model.values[target] = value
        if write and address == counter:
            done = sum(1 for _, clear in bench.counter_log if clear) - clears
            assert done <= 1, f"abandoned counter clear replayed {done} times"
        # A later read never returns data of the abandoned access
        value = await bench.read(m.IRQ_ENABLE)
        assert value == model.values[m.IRQ_ENABLE]
        bench.log.debug("trial %d: %s", trial, result)
    value = await bench.read(target)
    await ClockCycles(dut.i_clk, 40)
    assert await bench.read(target) == value, "a write was replayed"

    bench.log.info("APB reset: an access set up in the first cycle after the reset completes normally")
    for trial in range(6):
        await FallingEdge(dut.i_pclk)
        dut.i_presetn.value = 0
        await ClockCycles(dut.i_pclk, 2 + trial % 3, rising=False)
        dut.i_presetn.value = 1
        await RisingEdge(dut.i_pclk)
        await Timer(1, unit="ps")
        RawApb(dut).setup(m.IRQ_ENABLE, True, 0x100 + trial)
        await RisingEdge(dut.i_pclk)
        dut.apb_penable.value = 1
        waits = 0
        while True:
            await FallingEdge(dut.i_pclk)
            if dut.apb_pready.value == 1:
                break
            waits += 1
            assert waits < 200, "first access after the APB reset hung"
        assert dut.apb_pslverr.value == 0, "first access after the APB reset ended with PSLVERR"
        await RisingEdge(dut.i_pclk)
        RawApb(dut).idle()
        model.values[m.IRQ_ENABLE] = 0x100 + trial
        await bench.check_read(m.IRQ_ENABLE)
        bench.log.info("APB reset: first access completed after %d wait states", waits)


class LaunchMonitor:
    """Watches the APB slave: the request fields that each launch loads, and the edges on which its reset changes."""

    def __init__(self, dut):
        self.dut = dut
        self.apb = dut.u_csr.u_apb
        self.rises = set()
        self.reset_changes = []
        self.launches = []
        cocotb.start_soon(self._edges())
        cocotb.start_soon(self._reset())

    async def _edges(self):
        dut, apb = self.dut, self.apb
        before = read_int(apb.request_r)
        while True:
            await RisingEdge(dut.i_pclk)
            self.rises.add(get_sim_time("ps"))
            bus = (int(dut.apb_pwrite.value), read_int(dut.apb_paddr), read_int(dut.apb_pwdata),
                   read_int(dut.apb_pstrb))
            await ReadOnly()
            request = read_int(apb.request_r)
            if request & ~before:
                fields = (int(apb.write_r.value), read_int(apb.address_r), read_int(apb.wdata_r),
                          read_int(apb.strobe_r))
                assert fields == bus, f"launch loaded {fields} from the bus access {bus}"
                self.launches.append((get_sim_time("ps"), fields))
            before = request

    async def _reset(self):
        while True:
            await ValueChange(self.dut.apb_rst_n)
            self.reset_changes.append((get_sim_time("ps"), int(self.dut.apb_rst_n.value)))

    def check_reset_edges(self):
        off_edge = [(time, value) for time, value in self.reset_changes if time not in self.rises]
        assert not off_edge, f"APB slave reset changed away from an i_pclk rising edge at {off_edge[:4]}"


@cocotb.test()
async def apb_reset_at_launch(dut):
    bench = Bench(dut)
    await bench.start()
    model = bench.model
    rng = bench.rng
    monitor = LaunchMonitor(dut)
    target = m.SHARED_SIZE
    other = m.IRQ_ENABLE
    period = bench.pclk_ps
    offsets = {"mid setup": -(period // 2), "1 ps before the launch edge": -1, "at the launch edge": 0,
               "1 ps after the launch edge": 1, "mid access": period // 2}

    async def reset_pulse(delay, hold):
        await Timer(delay, unit="ps")
        dut.i_presetn.value = 0
        await ClockCycles(dut.i_pclk, hold, rising=False)
        dut.i_presetn.value = 1

    bench.log.info("APB reset at the launch: a write takes effect whole or not at all")
    for name, offset in offsets.items():
        outcomes = {"old": 0, "new": 0}
        for trial in range(8):
            old = model.values[target]
            new = ~old & 0xFFFF
            kept = model.values[other]
            await RisingEdge(dut.i_pclk)
            RawApb(dut).setup(target, True, new)
            pulse = cocotb.start_soon(reset_pulse(period + offset, 1 + trial % 3))
            await RisingEdge(dut.i_pclk)
            dut.apb_penable.value = 1
            for _ in range(400):
                await FallingEdge(dut.i_pclk)
                if dut.i_presetn.value == 0 or dut.apb_pready.value == 1:
                    break
            await RisingEdge(dut.i_pclk)
            RawApb(dut).idle()
            await pulse
            await ClockCycles(dut.i_pclk, 4)
            value = await bench.read(target)
            assert value in (old, new), (f"{name}: write of 0x{new:04x} over 0x{old:04x} left 0x{value:04x}")
            assert await bench.read(other) == kept, f"{name}: the abandoned write reached another register"
            outcomes["new" if value == new else "old"] += 1
            model.values[target] = value
        bench.log.info("APB reset %s: %d writes took effect, %d did not", name, outcomes["new"], outcomes["old"])

    bench.log.info("APB reset with i_pclk stopped: the next access is launched once and completes")
    for trial in range(4):
        await bench.read(other)
        await FallingEdge(dut.i_pclk)
        bench.pclk.stop()
        await Timer(3 * period + rng.randrange(period), unit="ps")
        dut.i_presetn.value = 0
        await Timer(rng.randrange(1, 2 * period), unit="ps")
        released_stopped = trial % 2 == 0
        if released_stopped:
            dut.i_presetn.value = 1
            await Timer(rng.randrange(1, period), unit="ps")
        bench.pclk.start()
        if not released_stopped:
            await ClockCycles(dut.i_pclk, 1 + trial, rising=False)
            dut.i_presetn.value = 1
        launches = len(monitor.launches)
        data = 0x0A00 + trial
        result = await RawApb(dut).transfer(other, True, data)
        assert result == (0, 0), f"write after a reset with i_pclk stopped ended with {result}"
        assert len(monitor.launches) == launches + 1, (
            f"write after a reset with i_pclk stopped launched {len(monitor.launches) - launches} times")
        model.values[other] = data
        await bench.check_read(other)

    monitor.check_reset_edges()
    bench.log.info("APB reset: %d launches checked whole, %d reset changes all on i_pclk rising edges",
                   len(monitor.launches), len(monitor.reset_changes))


@cocotb.test()
async def core_reset_mid_access(dut):
    bench = Bench(dut)
    await bench.start()
    model = bench.model
    raw = RawApb(dut)
    rng = bench.rng
    tolerance_ps = EDGE_TOLERANCE_PCLK * bench.pclk_ps

    bench.log.info("core reset: an access in flight ends, with PSLVERR unless it finished first")
    for trial in range(24):
        address = m.IRQ_ENABLE if trial % 3 else m.QUEUE_COUNTERS
        task = cocotb.start_soon(raw.transfer(address, trial % 2 == 0, 0x5A5A))
        await Timer(rng.randrange(bench.pclk_ps, 4 * bench.pclk_ps + 6 * bench.clk_ps), unit="ps")
        dut.i_rst_n.value = 0
        asserted = cocotb.utils.get_sim_time("ps")
        result = await task
        ended = cocotb.utils.get_sim_time("ps")
        error, _ = result
        if not error:
            assert ended - asserted <= tolerance_ps, "access completed without an error long after the core reset"
        await ClockCycles(dut.i_clk, 3)
        await bench.release_core()
        await bench.check_read(m.IRQ_ENABLE, "after core reset: ")
        await bench.check_read(m.SHARED_SIZE, "after core reset: ")

    bench.log.info("core reset: accesses during reset and initialization end with PSLVERR at once")
    await FallingEdge(dut.i_clk)
    dut.i_rst_n.value = 0
    await ClockCycles(dut.i_pclk, EDGE_TOLERANCE_PCLK)
    count = len(bench.waits)
    await bench.read(m.ID, error=True) if hasattr(m, "ID") else await bench.read(0, error=True)
    await bench.write(m.IRQ_ENABLE, 1, error=True)
    assert not any(wait for wait, _ in bench.waits[count:])

    bench.log.info("core reset: an access in the first cycle after the ports open")
    await FallingEdge(dut.i_clk)
    dut.i_rst_n.value = 1
    model.reset()
    bench.counters.clear()
    while dut.o_open.value == 0:
        await RisingEdge(dut.i_clk)
    error, data = await raw.transfer(0x0000, False)
    assert error or data == m.ID_VALUE, "first access after the core reset returned wrong data"
    bench.log.info("core reset: first access ended %s", "with PSLVERR" if error else "normally")
    await ClockCycles(dut.i_pclk, EDGE_TOLERANCE_PCLK)
    await bench.check_read(0x0000)
    await bench.model_write(m.IRQ_ENABLE, 0x3)
    await bench.check_read(m.IRQ_ENABLE)


IRQ_WALK_UNCORRECTABLE = 0
IRQ_RECLAIM_UNCORRECTABLE = 2


@cocotb.test()
async def sweep_auto(dut):
    bench = Bench(dut)
    await bench.start()
    model = bench.model
    bench.sweep_busy_length = 40
    walk = 1 << IRQ_WALK_UNCORRECTABLE
    reclaim = 1 << IRQ_RECLAIM_UNCORRECTABLE

    async def settle():
        await ClockCycles(dut.i_clk, 3 * bench.sweep_busy_length)

    bench.log.info("sweep auto: no sweep of its own while ENABLE is clear")
    await bench.check_read(m.SWEEP_AUTO)
    await bench.pulse(dut.i_irq_event, cycles=3, value=walk | reclaim)
    await settle()
    assert bench.sweep_starts == 0, f"{bench.sweep_starts} sweeps started with SWEEP_AUTO clear"

    bench.log.info("sweep auto: stops in consecutive cycles start one sweep")
    await bench.model_write(m.SWEEP_AUTO, 0xFFFFFFFF)
    await bench.check_read(m.SWEEP_AUTO)
    await bench.pulse(dut.i_irq_event, cycles=2, value=walk)
    await settle()
    assert bench.sweep_starts == 1, f"{bench.sweep_starts} sweeps for two stops before the start"

    bench.log.info("sweep auto: stops while a sweep runs start one more after it")
    await bench.pulse(dut.i_irq_event, value=reclaim)
    await ClockCycles(dut.i_clk, 6)
    for value in (walk, reclaim, walk | reclaim):
        await bench.pulse(dut.i_irq_event, value=value)
        await ClockCycles(dut.i_clk, 3)
    await settle()
    assert bench.sweep_starts == 3, f"{bench.sweep_starts} sweeps, expected 3"

    bench.log.info("sweep auto: clearing ENABLE while a sweep runs drops the one wanted after it")
    bench.sweep_busy_length = 400
    await bench.pulse(dut.i_irq_event, value=walk)
    await ClockCycles(dut.i_clk, 4)
    await bench.pulse(dut.i_irq_event, value=walk)
    await bench.model_write(m.SWEEP_AUTO, 0, strobe=0x1)
    await settle()
    assert bench.sweep_starts == 4, f"{bench.sweep_starts} sweeps, expected 4"
    await bench.check_read(m.SWEEP_AUTO)
    await bench.model_write(m.SWEEP_AUTO, 1, strobe=0x2)
    await bench.check_read(m.SWEEP_AUTO)
    bench.log.info("sweep auto: %d sweeps in all", bench.sweep_starts)
    bench.check_waits()


class BackToBack:
    """Drives APB transfers with each setup phase in the cycle after the previous transfer completed."""

    def __init__(self, dut):
        self.dut = dut
        self.waits = []

    async def run(self, accesses):
        dut = self.dut
        results = []
        await RisingEdge(dut.i_pclk)
        pins = RawApb(dut)
        for address, write, data in accesses:
            pins.setup(address, write, data)
            await RisingEdge(dut.i_pclk)
            dut.apb_penable.value = 1
            waits = 0
            while True:
                await FallingEdge(dut.i_pclk)
                if dut.apb_pready.value == 1:
                    break
                waits += 1
                assert waits < 400, f"transfer to 0x{address:04x} did not end"
            results.append((int(dut.apb_pslverr.value), read_int(dut.apb_prdata)))
            self.waits.append((address, write, waits))
            await RisingEdge(dut.i_pclk)
        pins.idle()
        return results


@cocotb.test()
async def back_to_back_waits(dut):
    bench = Bench(dut)
    await bench.start()
    model = bench.model
    rng = bench.rng
    # The statistics unit answers a counter request in its third cycle
    bench.counter_delay = 3
    ratio = bench.clk_ps / bench.pclk_ps
    bench.log.info("back to back: pclk at %.3f of clk, limit %d pclk cycles", ratio, bench.wait_limit())

    counters = [m.QUEUE_COUNTERS + 0x80 * rng.randrange(model.queues) + 8 * rng.randrange(10) for _ in range(4)]
    counters += [m.BANK_COUNTERS + 0x20 * rng.randrange(model.banks), m.LINK_COUNTERS + 8 * (model.banks - 1)]
    for address in counters:
        bench.counters[address] = rng.getrandbits(48)
    plain = [0x0000, m.IRQ_ENABLE, m.LINK_INJECT, m.SWEEP_TIMEOUT, 0x0110, m.PORT_COUNTERS + 0x14]
    accesses = []
    expected = []
    for _ in range(240):
        kind = rng.randrange(4)
        if kind == 0:
            address = rng.choice(counters)
            accesses.append((address, False, 0))
            expected.append(None)
        elif kind == 1:
            address = rng.choice(counters) + 4
            accesses.append((address, False, 0))
            expected.append(None)
        elif kind == 2:
            address = rng.choice([m.IRQ_ENABLE, m.SWEEP_TIMEOUT, m.LIGHT_SLEEP_IDLE])
            data = rng.getrandbits(32)
            accesses.append((address, True, data))
            expected.append(None)
        else:
            address = rng.choice(plain)
            accesses.append((address, False, 0))
            expected.append(None)
    driver = BackToBack(dut)
    results = await driver.run(accesses)

    # Replay the accesses on the model to check the data of every read
    for (address, write, data), (error, rdata) in zip(accesses, results):
        assert not error, f"access to 0x{address:04x} ended with PSLVERR"
        if write:
            model.write(address, data)
        else:
            value = model.expected_read(address, bench.input_value, bench.counters)
            assert rdata == value, f"back-to-back read of 0x{address:04x} returned 0x{rdata:08x}, expected 0x{value:08x}"

    worst = max(waits for _, _, waits in driver.waits)
    by_kind = {}
    for address, write, waits in driver.waits:
        kind = "write" if write else ("counter" if address >= m.BANK_COUNTERS else "read")
        by_kind[kind] = max(by_kind.get(kind, 0), waits)
    bench.log.info("back to back: %d transfers, worst wait %d pclk cycles (%s), limit %d", len(driver.waits), worst,
                   ", ".join(f"{kind} {value}" for kind, value in sorted(by_kind.items())), bench.wait_limit())
    assert worst <= bench.wait_limit(), f"a back-to-back transfer waited {worst} pclk cycles, limit {bench.wait_limit()}"
    bench.check_waits()
