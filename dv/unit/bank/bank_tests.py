# Packet bank unit tests

import os
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, Timer

CLOCK_NS = 10
SETTLE_NS = 1
CELL_W = 512
PRIO_W = 2
BEST_EFFORT, SCHEDULED, FIRST = 0, 1, 2
# Cycles from grant to data, from the parameter table of the specification
BANK_READ_LATENCY = 4
# Pages used per bank, so that reads often meet recent writes
PAGES_USED = 8


def field(value, item, width):
    return (value >> (item * width)) & ((1 << width) - 1)


def pack(values, width):
    word = 0
    for item, value in enumerate(values):
        word |= (value & ((1 << width) - 1)) << (item * width)
    return word


class Bench:
    """Drives the bank as the walkers and the write pipeline do, and checks every read return against a memory model."""

    def __init__(self, dut):
        self.dut = dut
        self.rng = random.Random(int(os.environ.get("BANK_SEED", "1")))
        self.ports = len(dut.o_read_ready)
        self.banks = len(dut.o_write_ready)
        self.page_w = len(dut.i_write_page)
        self.index_w = self.page_w - (self.banks - 1).bit_length()
        self.memory = {}
        self.expected = {}
        self.cycle = 0
        self.accepted = 0
        self.returned = 0
        self.writes = 0
        self.write_waits = 0

        # Per-port request held until accepted, as the walkers hold theirs
        self.request = [None] * self.ports
        self.write_wait = 0

    def page(self, bank, index):
        return (bank << self.index_w) | index

    def random_data(self):
        return self.rng.getrandbits(CELL_W)

    async def start(self, light_sleep_idle):
        dut = self.dut
        dut.i_rst_n.value = 0
        dut.i_shutdown.value = 0
        dut.i_write_wait.value = 0
        dut.i_light_sleep_idle.value = light_sleep_idle
        dut.i_write_valid.value = 0
        dut.i_write_page.value = 0
        dut.i_write_data.value = 0
        dut.i_read_valid.value = 0
        dut.i_read_page.value = 0
        dut.i_read_prio.value = 0
        cocotb.start_soon(Clock(dut.i_clk, CLOCK_NS, unit="ns").start())
        for _ in range(4):
            await FallingEdge(dut.i_clk)
        dut.i_rst_n.value = 1
        for _ in range(4):
            await FallingEdge(dut.i_clk)
        dut._log.info("bank: %d ports, %d banks, read latency %d", self.ports, self.banks, BANK_READ_LATENCY)

    async def step(self, write=None):
        """Run one cycle: present the held reads and at most one write, then check the returns of this cycle."""
        dut = self.dut
        valid = [request is not None for request in self.request]
        dut.i_read_valid.value = pack(valid, 1)
        dut.i_read_page.value = pack([r[0] if r else 0 for r in self.request], self.page_w)
        dut.i_read_prio.value = pack([r[1] if r else 0 for r in self.request], PRIO_W)
        dut.i_write_wait.value = self.write_wait
        dut.i_write_valid.value = 0
        await Timer(SETTLE_NS, unit="ns")

        # Check the returns of this cycle
        rvalid = int(dut.o_read_rvalid.value)
        data = int(dut.o_read_data.value) if rvalid else 0
        due = self.expected.pop(self.cycle, {})
        for port in range(self.ports):
            if (rvalid >> port) & 1:
                assert port in due, f"cycle {self.cycle}: port {port} read data without a request"
                got = field(data, port, CELL_W)
                page, want = due.pop(port)
                assert got == want, f"cycle {self.cycle}: port {port} page {page:#x} read {got:#x}, model {want:#x}"
                self.returned += 1
        assert not due, f"cycle {self.cycle}: read data of ports {sorted(due)} missing"

        # Take the accepted reads with the memory as the earlier writes left it
        ready = int(dut.o_read_ready.value)
        for port in range(self.ports):
            if valid[port] and (ready >> port) & 1:
                page = self.request[port][0]
                self.expected.setdefault(self.cycle + BANK_READ_LATENCY, {})[port] = (page, self.memory.get(page))
                self.request[port] = None
                self.accepted += 1
            elif not valid[port]:
                pass
            else:
                assert not (ready >> port) & 1

        # Issue the write only where its bank is ready, and report a wait otherwise
        self.write_wait = 0
        taken = False
        if write is not None:
            page, value = write
            bank = page >> self.index_w
            if (int(dut.o_write_ready.value) >> bank) & 1:
                dut.i_write_valid.value = 1
                dut.i_write_page.value = page
                dut.i_write_data.value = value
                self.memory[page] = value
                self.writes += 1
                taken = True
            else:
                self.write_wait = 1 << bank
                self.write_waits += 1

        await FallingEdge(dut.i_clk)
        self.cycle += 1
        return taken

    async def drain(self):
        self.request = [None] * self.ports
        for _ in range(BANK_READ_LATENCY + 2):
            await self.step()
        assert not self.expected, f"reads never returned: {self.expected}"

    async def prefill(self):
        for bank in range(self.banks):
            for index in range(PAGES_USED):
                page = self.page(bank, index)
                while not await self.step((page, self.random_data())):
                    pass
        self.dut._log.info("bank: %d pages written before the reads", self.writes)


@cocotb.test()
async def random_traffic(dut):
    bench = Bench(dut)
    await bench.start(light_sleep_idle=6)
    await bench.prefill()

    write = None
    for _ in range(4000):
        for port in range(bench.ports):
            if bench.request[port] is None and bench.rng.random() < 0.6:
                page = bench.page(bench.rng.randrange(bench.banks), bench.rng.randrange(PAGES_USED))
                prio = bench.rng.choice([BEST_EFFORT, BEST_EFFORT, SCHEDULED, FIRST])
                bench.request[port] = (page, prio)
        if write is None and bench.rng.random() < 0.5:
            page = bench.page(bench.rng.randrange(bench.banks), bench.rng.randrange(PAGES_USED))
            write = (page, bench.random_data())
        if await bench.step(write):
            write = None
        # Quiet spells let the banks enter light sleep
        if bench.rng.random() < 0.01:
            bench.request = [None] * bench.ports
            write = None
            for _ in range(bench.rng.randint(8, 20)):
                await bench.step()
    await bench.drain()

    dut._log.info("bank: %d reads accepted and returned, %d writes, %d cycles of write wait",
                  bench.accepted, bench.writes, bench.write_waits)
    assert bench.returned == bench.accepted
    assert bench.writes > 1000 and bench.accepted > 4000


@cocotb.test()
async def full_rate(dut):
    bench = Bench(dut)
    await bench.start(light_sleep_idle=0)
    await bench.prefill()

    # Every port reads its own bank each cycle, so every read is taken at once
    cycles = 500
    start_accepted = bench.accepted
    for cycle in range(cycles):
        for port in range(bench.ports):
            assert bench.request[port] is None, f"cycle {bench.cycle}: port {port} read not taken at once"
            bank = (port + cycle) % bench.banks
            bench.request[port] = (bench.page(bank, bench.rng.randrange(PAGES_USED)), SCHEDULED)
        await bench.step()
    await bench.drain()

    rate = (bench.accepted - start_accepted) / (cycles * bench.ports)
    dut._log.info("bank: %.3f reads per port per cycle over %d cycles, every one returned after %d cycles", rate,
                  cycles, BANK_READ_LATENCY)
    assert rate == 1.0


@cocotb.test()
async def read_after_write(dut):
    bench = Bench(dut)
    await bench.start(light_sleep_idle=0)
    await bench.prefill()

    # Read each page in the cycle after its write, from every port in turn
    checked = 0
    for round_index in range(200):
        bank = bench.rng.randrange(bench.banks)
        page = bench.page(bank, bench.rng.randrange(PAGES_USED))
        while not await bench.step((page, bench.random_data())):
            pass
        port = round_index % bench.ports
        bench.request[port] = (page, bench.rng.choice([BEST_EFFORT, SCHEDULED, FIRST]))
        await bench.step()
        assert bench.request[port] is None, f"cycle {bench.cycle}: read after write not taken"
        checked += 1
    await bench.drain()
    dut._log.info("bank: %d reads in the cycle after their write returned the new data", checked)
