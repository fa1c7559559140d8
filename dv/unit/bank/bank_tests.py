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
BANK_READ_LATENCY = 5
# Pages used per bank, so that reads often meet recent writes
PAGES_USED = 8
# Cycles a macro takes no access after light sleep ends, as the build sets it
WAKE = int(os.environ.get("BANK_WAKE", "1"))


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
        self.history = {}
        self.cycle = 0
        self.accepted = 0
        self.returned = 0
        self.writes = 0
        self.write_waits = 0
        self.after_write = 0
        self.slot_cycles = []

        # Per-port request held until accepted, as the walkers hold theirs, and the accepted reads in order
        self.request = [None] * self.ports
        self.in_flight = [[] for _ in range(self.ports)]
        self.write_wait = 0
        self.shutdown = 0

    def page(self, bank, index):
        return (bank << self.index_w) | index

    def random_data(self):
        return self.rng.getrandbits(CELL_W)

    def value_at(self, page, cycle):
        """Data of the page for a read granted in this cycle: the last write issued in an earlier cycle."""
        value = None
        for written, data in self.history.get(page, []):
            if written < cycle:
                value = data
        return value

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
        dut._log.info("bank: %d ports, %d banks, read latency %d after the grant", self.ports, self.banks,
                      BANK_READ_LATENCY)

    async def step(self, write=None):
        """Run one cycle: present the held reads and at most one write, then check the returns of this cycle."""
        dut = self.dut
        valid = [request is not None for request in self.request]
        dut.i_read_valid.value = pack(valid, 1)
        dut.i_read_page.value = pack([r[0] if r else 0 for r in self.request], self.page_w)
        dut.i_read_prio.value = pack([r[1] if r else 0 for r in self.request], PRIO_W)
        dut.i_write_wait.value = self.write_wait
        dut.i_shutdown.value = self.shutdown
        dut.i_write_valid.value = 0
        await Timer(SETTLE_NS, unit="ns")

        # Check the returns of this cycle in the order of acceptance, against the memory at the grant
        rvalid = int(dut.o_read_rvalid.value)
        data = int(dut.o_read_data.value) if rvalid else 0
        grant_cycle = self.cycle - BANK_READ_LATENCY
        for port in range(self.ports):
            if (rvalid >> port) & 1:
                assert self.in_flight[port], f"cycle {self.cycle}: port {port} read data without a request"
                page, accepted = self.in_flight[port].pop(0)
                assert grant_cycle > accepted, (f"cycle {self.cycle}: port {port} read of page {page:#x} granted "
                                                f"in cycle {grant_cycle}, not after its slot cycle {accepted}")
                got = field(data, port, CELL_W)
                want = self.value_at(page, grant_cycle)
                assert got == want, f"cycle {self.cycle}: port {port} page {page:#x} read {got:#x}, model {want:#x}"
                if any(written == grant_cycle - 1 for written, _ in self.history.get(page, [])):
                    self.after_write += 1
                self.slot_cycles.append(grant_cycle - accepted)
                self.returned += 1

        # Take the accepted reads into the slot model
        ready = int(dut.o_read_ready.value)
        for port in range(self.ports):
            if valid[port] and (ready >> port) & 1:
                self.in_flight[port].append((self.request[port][0], self.cycle))
                self.request[port] = None
                self.accepted += 1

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
                self.history.setdefault(page, []).append((self.cycle, value))
                self.writes += 1
                taken = True
            else:
                self.write_wait = 1 << bank
                self.write_waits += 1

        await FallingEdge(dut.i_clk)
        self.cycle += 1
        return taken

    async def drain(self):
        """Let the held reads in, then wait for every accepted read to return."""
        for _ in range(200):
            if not any(self.request) and not any(self.in_flight):
                break
            await self.step()
        assert not any(self.request), f"reads never accepted: {self.request}"
        assert not any(self.in_flight), f"reads never returned: {self.in_flight}"

    async def prefill(self, banks=None):
        for bank in range(self.banks) if banks is None else banks:
            for index in range(PAGES_USED):
                page = self.page(bank, index)
                while not await self.step((page, self.random_data())):
                    pass
        self.dut._log.info("bank: %d pages written before the reads", self.writes)

    def offer_reads(self, closed=()):
        """Give every idle port a random read of an open bank."""
        open_banks = [bank for bank in range(self.banks) if bank not in closed]
        for port in range(self.ports):
            if self.request[port] is None and self.rng.random() < 0.6:
                page = self.page(self.rng.choice(open_banks), self.rng.randrange(PAGES_USED))
                prio = self.rng.choice([BEST_EFFORT, BEST_EFFORT, SCHEDULED, FIRST])
                self.request[port] = (page, prio)

    def random_write(self, banks):
        page = self.page(self.rng.choice(banks), self.rng.randrange(PAGES_USED))
        return page, self.random_data()

    def bank_of(self, page):
        return page >> self.index_w


@cocotb.test()
async def random_traffic(dut):
    bench = Bench(dut)
    await bench.start(light_sleep_idle=6)
    await bench.prefill()

    write = None
    for _ in range(4000):
        bench.offer_reads()
        if write is None and bench.rng.random() < 0.5:
            write = bench.random_write(range(bench.banks))
        if await bench.step(write):
            write = None
        # Quiet spells let the banks enter light sleep. Held reads stay held until taken.
        if bench.rng.random() < 0.01:
            write = None
            for _ in range(bench.rng.randint(8, 20)):
                await bench.step()
    await bench.drain()

    dut._log.info("bank: %d reads accepted and returned, %d writes, %d cycles of write wait, at most %d cycles "
                  "from slot to grant", bench.accepted, bench.writes, bench.write_waits, max(bench.slot_cycles))
    assert bench.returned == bench.accepted
    assert bench.writes > 1000 and bench.accepted > 4000


@cocotb.test()
async def full_rate(dut):
    bench = Bench(dut)
    await bench.start(light_sleep_idle=0)
    await bench.prefill()

    # Every port reads its own bank each cycle, so every read is taken at once and granted from the slot in the
    # next cycle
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
    dut._log.info("bank: %.3f reads per port per cycle over %d cycles, granted %d to %d cycles after the slot took "
                  "them", rate, cycles, min(bench.slot_cycles), max(bench.slot_cycles))
    assert rate == 1.0
    assert set(bench.slot_cycles) == {1}, f"reads waited in the slot: {sorted(set(bench.slot_cycles))}"


@cocotb.test()
async def read_after_write(dut):
    bench = Bench(dut)
    await bench.start(light_sleep_idle=0)
    await bench.prefill()

    # Offer each read with its page's write, so the slot takes it in the write cycle and the bank grants it in the
    # next one, while the write is still in the macro registers
    checked = 0
    for round_index in range(200):
        bank = bench.rng.randrange(bench.banks)
        page = bench.page(bank, bench.rng.randrange(PAGES_USED))
        port = round_index % bench.ports
        bench.request[port] = (page, bench.rng.choice([BEST_EFFORT, SCHEDULED, FIRST]))
        assert await bench.step((page, bench.random_data())), f"cycle {bench.cycle}: write to an idle bank not taken"
        assert bench.request[port] is None, f"cycle {bench.cycle}: read with its write not taken"
        await bench.step()
        checked += 1
    await bench.drain()
    dut._log.info("bank: %d of %d reads granted in the cycle after their write returned the new data",
                  bench.after_write, checked)
    assert bench.after_write == checked


@cocotb.test()
async def sleep_exit(dut):
    bench = Bench(dut)
    await bench.start(light_sleep_idle=4)
    await bench.prefill()

    # Let every bank fall asleep, then read from sleeping banks. The read wakes its bank as the slot takes it, and
    # the bank grants it once the wake time has passed, in the next cycle for a wake time of 1.
    dut._log.info("bank: wake time %d cycles", WAKE)
    checked = 0
    for _ in range(20):
        for _ in range(12):
            await bench.step()
        asleep = int(dut.o_light_sleep.value)
        assert asleep == (1 << bench.banks) - 1, f"cycle {bench.cycle}: banks 0x{asleep:x} of all asleep after idling"
        banks = bench.rng.sample(range(bench.banks), min(bench.ports, bench.banks))
        for port, bank in enumerate(banks):
            bench.request[port] = (bench.page(bank, bench.rng.randrange(PAGES_USED)),
                                   bench.rng.choice([BEST_EFFORT, SCHEDULED, FIRST]))
            checked += 1
        start = len(bench.slot_cycles)
        await bench.drain()
        waits = bench.slot_cycles[start:]
        assert waits and set(waits) == {WAKE}, \
            f"cycle {bench.cycle}: reads of sleeping banks waited {waits} in the slot, wake time {WAKE}"
    dut._log.info("bank: %d reads of sleeping banks, each granted %d cycles after its slot took it", checked, WAKE)


@cocotb.test()
async def shutdown(dut):
    bench = Bench(dut)
    await bench.start(light_sleep_idle=6)
    await bench.prefill()

    # Drain one bank at a time under random traffic to the others, shut it down while writes wait for
    # it, then wake it, write its pages again and open it to reads
    rounds = 24
    refused = 0
    write = None
    for _ in range(rounds):
        bank = bench.rng.randrange(bench.banks)
        others = [other for other in range(bench.banks) if other != bank]
        if write is not None and bench.bank_of(write[0]) == bank:
            write = None

        # Wait until no read for the bank is held and the bank reports idle
        for _ in range(200):
            held = any(request is not None and bench.bank_of(request[0]) == bank for request in bench.request)
            if not held and not (int(dut.o_busy.value) >> bank) & 1:
                break
            bench.offer_reads(closed=(bank,))
            if write is None and bench.rng.random() < 0.5:
                write = bench.random_write(others)
            if await bench.step(write):
                write = None
        assert not (int(dut.o_busy.value) >> bank) & 1, f"cycle {bench.cycle}: bank {bank} never went idle"

        # Shut the bank down, and offer it writes from the cycle after
        bench.shutdown = 1 << bank
        for index in range(PAGES_USED):
            bench.history.setdefault(bench.page(bank, index), []).append((bench.cycle, None))
        for cycle in range(bench.rng.randint(4, 12)):
            bench.offer_reads(closed=(bank,))
            if cycle > 0 and bench.rng.random() < 0.5:
                assert not await bench.step(bench.random_write([bank])), \
                    f"cycle {bench.cycle}: write taken by shut-down bank {bank}"
                refused += 1
                continue
            if write is None and bench.rng.random() < 0.5:
                write = bench.random_write(others)
            if await bench.step(write):
                write = None

        # Wake the bank, which must take a write in the next cycle
        bench.shutdown = 0
        await bench.step()
        assert (int(dut.o_write_ready.value) >> bank) & 1, \
            f"cycle {bench.cycle}: bank {bank} not ready in the cycle after its shutdown"
        await bench.prefill([bank])
    await bench.drain()

    dut._log.info("bank: %d shutdowns, %d writes refused by shut-down banks, %d reads returned", rounds, refused,
                  bench.returned)
    assert bench.returned == bench.accepted
    assert refused > rounds
