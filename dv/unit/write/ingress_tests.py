# Ingress unit tests

import os
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, Timer

from ingress_model import ALL_KEEP, IngressModel, beats_of

CLOCK_NS = 10
MAX_FRAME_LEN = (1 << 14) - 1


class Bench:
    """Drives one ingress port cycle by cycle and checks it against the model."""

    def __init__(self, dut, max_length=MAX_FRAME_LEN, valid_chance=0.8, ready_chance=0.8, max_cycles=200_000):
        self.dut = dut
        self.rng = random.Random(int(os.environ.get("INGRESS_SEED", "1")))
        self.user_w = len(dut.i_rx_tuser)
        self.info_w = len(dut.o_cell_info)
        self.model = IngressModel(max_length)
        self.valid_chance = valid_chance
        self.ready_chance = ready_chance
        self.max_cycles = max_cycles
        self.cycle = 0
        self.beats = []
        self.expected_error = 0
        self.cells = 0
        self.errors = [0, 0, 0]
        self.full_cycles = 0
        self.hold_ready = False

    async def reset(self):
        dut = self.dut
        dut.i_rst_n.value = 0
        cocotb.start_soon(Clock(dut.i_clk, CLOCK_NS, unit="ns").start())
        dut.i_open.value = 0
        dut.i_max_length.value = self.model.max_length
        dut.i_rx_tvalid.value = 0
        dut.i_rx_tdata.value = 0
        dut.i_rx_tkeep.value = 0
        dut.i_rx_tlast.value = 0
        dut.i_rx_tuser.value = 0
        dut.i_cell_ready.value = 0
        for _ in range(4):
            await FallingEdge(dut.i_clk)
        dut.i_rst_n.value = 1
        await FallingEdge(dut.i_clk)
        assert dut.o_rx_tready.value == 0, "ready while closed"
        dut.i_open.value = 1

    def send(self, beats):
        self.beats += beats

    def set_max_length(self, value):
        self.model.max_length = value
        self.dut.i_max_length.value = value

    def decode_info(self, word):
        # {first, last, bad, bytes[7], length[14], user}
        user = word & ((1 << self.user_w) - 1)
        word >>= self.user_w
        length = word & 0x3FFF
        word >>= 14
        size = word & 0x7F
        word >>= 7
        return {
            "bad": word & 1,
            "last": (word >> 1) & 1,
            "first": (word >> 2) & 1,
            "bytes": size,
            "length": length,
            "user": user,
        }

    def check_cell(self, data, info):
        expected = self.model.pop()
        got = self.decode_info(info)
        where = f"cell {self.cells} at cycle {self.cycle}"
        assert got["first"] == expected.first, f"{where}: first {got['first']} expected {expected.first}"
        assert got["last"] == expected.last, f"{where}: last {got['last']} expected {expected.last}"
        assert got["bad"] == expected.bad, f"{where}: bad {got['bad']} expected {expected.bad}"
        assert got["user"] == expected.user, f"{where}: user {got['user']:#x} expected {expected.user:#x}"
        if not expected.bad:
            assert got["bytes"] == expected.bytes, f"{where}: bytes {got['bytes']} expected {expected.bytes}"
            assert got["length"] == expected.length, f"{where}: length {got['length']} expected {expected.length}"
            mask = (1 << (8 * expected.bytes)) - 1
            want = int.from_bytes(expected.data, "little") & mask
            assert data & mask == want, f"{where}: data differs in the first {expected.bytes} bytes"
        self.cells += 1

    async def step(self):
        dut = self.dut
        await FallingEdge(dut.i_clk)
        self.cycle += 1
        assert self.cycle < self.max_cycles, f"watchdog: {self.cycle} cycles"
        await Timer(1, unit="ns")

        # Outputs of this cycle
        ready = int(dut.o_rx_tready.value)
        assert ready == int(self.model.ready()), f"cycle {self.cycle}: tready {ready}, model {int(self.model.ready())}"
        error = int(dut.o_error.value)
        assert error == self.expected_error, f"cycle {self.cycle}: error pulse {error:03b} expected {self.expected_error:03b}"
        for bit in range(3):
            self.errors[bit] += (error >> bit) & 1
        if not ready:
            self.full_cycles += 1

        # Offer a beat
        beat = None
        if self.beats and self.rng.random() < self.valid_chance:
            beat = self.beats[0]
            dut.i_rx_tvalid.value = 1
            dut.i_rx_tdata.value = beat.data
            dut.i_rx_tkeep.value = beat.keep
            dut.i_rx_tlast.value = int(beat.last)
            dut.i_rx_tuser.value = beat.user
        else:
            dut.i_rx_tvalid.value = 0
            dut.i_rx_tdata.value = self.rng.getrandbits(64)
            dut.i_rx_tkeep.value = self.rng.getrandbits(8)
            dut.i_rx_tlast.value = self.rng.getrandbits(1)
            dut.i_rx_tuser.value = self.rng.getrandbits(self.user_w)

        # Take a cell
        take = not self.hold_ready and self.rng.random() < self.ready_chance
        dut.i_cell_ready.value = int(take)
        if int(dut.o_cell_valid.value) and take:
            self.check_cell(dut.o_cell_data.value.to_unsigned(), dut.o_cell_info.value.to_unsigned())
        elif not int(dut.o_cell_valid.value):
            assert not self.model.fifo, f"cycle {self.cycle}: no cell offered, model holds {len(self.model.fifo)}"

        # Apply the beat at the coming edge
        self.expected_error = 0
        if beat is not None and ready:
            self.beats.pop(0)
            self.expected_error = self.model.accept(beat).error

    async def drain(self, extra=20):
        while self.beats or self.model.fifo:
            await self.step()
        for _ in range(extra):
            await self.step()
        assert not self.model.fifo

    def frame(self, length, user=None, **kwargs):
        payload = bytes(self.rng.getrandbits(8) for _ in range(length))
        if user is None:
            user = self.rng.getrandbits(self.user_w)
        return beats_of(payload, user, user_width=self.user_w, rng=self.rng, **kwargs)


@cocotb.test()
async def lengths(dut):
    """Frames of 1 to 200 bytes and a few large ones."""
    bench = Bench(dut)
    await bench.reset()
    sizes = list(range(1, 201)) + [511, 512, 513, 1518, 9000, MAX_FRAME_LEN]
    for length in sizes:
        bench.send(bench.frame(length))
    await bench.drain()
    dut._log.info(f"lengths: {len(sizes)} frames, {bench.cells} cells in {bench.cycle} cycles")
    assert bench.errors == [0, 0, 0]


@cocotb.test()
async def keep_gaps(dut):
    """A tkeep gap mid-frame, in the first beat, and on a last beat, each followed by a good frame."""
    bench = Bench(dut)
    await bench.reset()
    cases = [
        bench.frame(300, gap_at=0),
        bench.frame(300, gap_at=7),
        bench.frame(300, gap_at=8),
        bench.frame(300, gap_at=20),
        bench.frame(64, last_keep=0),
        bench.frame(70, last_keep=0b0101),
        bench.frame(8, last_keep=0b1000_0001),
        bench.frame(16, last_keep=ALL_KEEP & ~1),
    ]
    for beats in cases:
        bench.send(beats)
        bench.send(bench.frame(bench.rng.randint(1, 200)))
    await bench.drain()
    dut._log.info(f"keep_gaps: {bench.errors[0]} gaps counted, {bench.cells} cells")
    assert bench.errors[0] == len(cases)


@cocotb.test()
async def over_length(dut):
    """Frames at, just over and well over the port's maximum length."""
    bench = Bench(dut)
    await bench.reset()
    expected = 0
    for limit in (100, 64, 1):
        bench.set_max_length(limit)
        for length in (limit - 1, limit, limit + 1, limit + 7, limit + 8, 3 * limit + 70):
            if length < 1:
                continue
            bench.send(bench.frame(length))
            expected += length > limit
        await bench.drain()
    bench.set_max_length(MAX_FRAME_LEN)
    bench.send(bench.frame(1000))
    await bench.drain()
    dut._log.info(f"over_length: {bench.errors[1]} over-length frames, {bench.cells} cells")
    assert bench.errors[1] == expected


@cocotb.test()
async def error_bit(dut):
    """The error bit counts only on the last beat."""
    bench = Bench(dut)
    await bench.reset()
    for length in (1, 8, 9, 64, 65, 128, 500):
        bench.send(bench.frame(length, error_bit=1))
        beats = bench.frame(length)
        for beat in beats[:-1]:
            beat.user |= 1
        bench.send(beats)
    await bench.drain()
    dut._log.info(f"error_bit: {bench.errors[2]} errored frames, {bench.cells} cells")
    assert bench.errors[2] == 7


@cocotb.test()
async def fifo_full(dut):
    """Hold the cell side so the FIFO fills, then drain it; tready must fall only when full."""
    bench = Bench(dut, valid_chance=1.0, ready_chance=1.0)
    await bench.reset()
    bench.hold_ready = True
    bench.send(bench.frame(1000))
    for _ in range(100):
        await bench.step()
    assert len(bench.model.fifo) == 4, "FIFO did not fill"
    assert bench.full_cycles > 50, "tready did not fall"
    bench.hold_ready = False
    bench.ready_chance = 0.3
    for length in (1, 60, 100, 300):
        bench.send(bench.frame(length))
    # Dropped beats of a bad frame pass even while the FIFO is full
    bench.send(bench.frame(400, gap_at=2))
    bench.send(bench.frame(200))
    await bench.drain()
    dut._log.info(f"fifo_full: {bench.full_cycles} cycles with tready low, {bench.cells} cells")


@cocotb.test()
async def random_mix(dut):
    """Random lengths, errors and handshakes."""
    bench = Bench(dut, valid_chance=0.9, ready_chance=0.5)
    await bench.reset()
    bench.set_max_length(2000)
    for _ in range(300):
        length = bench.rng.choice([bench.rng.randint(1, 130), bench.rng.randint(1, 2100)])
        kind = bench.rng.random()
        if kind < 0.1:
            beats = bench.frame(length, error_bit=1)
        elif kind < 0.2 and length > 16:
            beats = bench.frame(length, gap_at=bench.rng.randint(0, (length - 1) // 8 - 1))
        else:
            beats = bench.frame(length)
        bench.send(beats)
    await bench.drain()
    dut._log.info(f"random_mix: {bench.cells} cells, errors {bench.errors}, {bench.cycle} cycles")

