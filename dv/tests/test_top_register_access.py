# Register access types, commits, interrupts and resets of each domain

import sys
from pathlib import Path

import cocotb
import pytest
from cocotb.triggers import ClockCycles, FallingEdge, RisingEdge
from cocotbext.apb.constants import ApbProt

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

from tb.bench import run_top  # noqa: E402
from tb.env import CLOCK_PS, PCLK_PS, TopEnv  # noqa: E402
from tb.regs import IRQ_BITS, RO, RW, W1C, WC, WO, Registers, RegisterError  # noqa: E402

IRQ_DELAY = 4
COMMIT_CYCLES = 256
CHANGE_LIMIT = 4 * PCLK_PS // CLOCK_PS + 1
ACCESS_LIMIT = 64
PATTERNS = (0xFFFFFFFF, 0xA5A5A5A5, 0x5A5A5A5A)


async def start(dut, watchdog=400_000):
    env = TopEnv(dut, watchdog=watchdog)
    await env.start()
    return env, Registers(env)


async def get(regs, name, index=0):
    response = await regs.read(name, index)
    if response.error:
        raise RegisterError(f"read of {name}[{index}] ended with PSLVERR")
    return response.data


async def put(regs, name, value, index=0, strobe=0xF):
    response = await regs.write(name, value, index, strobe)
    if response.error:
        raise RegisterError(f"write of {name}[{index}] = 0x{value:08x} ended with PSLVERR")


def irq_bit(name):
    return 1 << IRQ_BITS.index(name)


async def irq_within(env, level, limit=IRQ_DELAY):
    """Wait at most limit core cycles for o_irq to reach level."""
    for _ in range(limit + 1):
        if int(env.dut.o_irq.value) == level:
            return
        await RisingEdge(env.dut.i_clk)
    env.fail(f"o_irq not {level} within {limit} core cycles")


class RawApb:
    """Drives the APB pins by hand, so that a transfer can be abandoned in any cycle."""

    def __init__(self, dut):
        self.dut = dut

    async def setup(self, write, address, data=0, strobe=0xF):
        dut = self.dut
        await FallingEdge(dut.i_pclk)
        dut.apb_psel.value = 1
        dut.apb_penable.value = 0
        dut.apb_pwrite.value = int(write)
        dut.apb_paddr.value = address
        dut.apb_pwdata.value = data
        dut.apb_pstrb.value = strobe
        await FallingEdge(dut.i_pclk)
        dut.apb_penable.value = 1

    def idle(self):
        dut = self.dut
        dut.apb_psel.value = 0
        dut.apb_penable.value = 0
        dut.apb_pwrite.value = 0

    async def hold(self, cycles):
        """Keep the access phase for up to cycles edges, and end the transfer if it completes meanwhile."""
        dut = self.dut
        for _ in range(cycles):
            await RisingEdge(dut.i_pclk)
            completed = dut.apb_pready.value.is_resolvable and int(dut.apb_pready.value)
            await FallingEdge(dut.i_pclk)
            if completed:
                self.idle()
                return True
        return False

    async def finish(self, limit=ACCESS_LIMIT):
        """Wait for the completing edge of the transfer in its access phase, return (error, data)."""
        dut = self.dut
        for _ in range(limit):
            await RisingEdge(dut.i_pclk)
            if dut.apb_pready.value.is_resolvable and int(dut.apb_pready.value):
                result = (bool(int(dut.apb_pslverr.value)), int(dut.apb_prdata.value))
                await FallingEdge(dut.i_pclk)
                self.idle()
                return result
        raise RegisterError(f"transfer not completed within {limit} i_pclk cycles")


@cocotb.test()
async def access_types(dut):
    env, regs = await start(dut)
    register_map = regs.map
    await get(regs, "ID")

    # Read back every RW register with reserved bits written as ones, then restore the reset value
    env.log.info("RW registers: read back, reserved bits zero")
    for register, index, _ in register_map.entries():
        if register.kind != RW:
            continue
        for pattern in PATTERNS:
            await put(regs, register.name, pattern, index)
            value = await get(regs, register.name, index)
            expected = pattern & register.mask & ~register.volatile
            assert value & ~register.volatile == expected, \
                f"{register.name}[{index}] reads 0x{value:08x} after 0x{pattern:08x}, expected 0x{expected:08x}"
        await put(regs, register.name, register.reset_value(index), index)

    # Shadow writes leave the active copies alone until a commit
    for register, index, _ in register_map.entries():
        if register.active:
            value = await get(regs, register.name, index)
            assert value == register.reset_value(index), f"{register.name}[{index}] reads 0x{value:08x}"

    # RO registers ignore writes without an error
    env.log.info("RO registers: writes ignored")
    for register, index, _ in register_map.entries():
        if register.kind != RO or register.group == "bank counters" or register.name in ("BANK_LIGHT_SLEEP",
                                                                                          "LINK_LIGHT_SLEEP"):
            continue
        before = await get(regs, register.name, index)
        await put(regs, register.name, ~before & 0xFFFFFFFF, index)
        after = await get(regs, register.name, index)
        assert after == before, f"{register.name}[{index}] changed from 0x{before:08x} to 0x{after:08x}"

    # WO registers read zero, written with no command bit set, and with every bit that starts nothing
    env.log.info("WO registers: read zero")
    for register, index, _ in register_map.entries():
        if register.kind == WO:
            await put(regs, register.name, 0, index)
            value = await get(regs, register.name, index)
            assert value == 0, f"{register.name}[{index}] reads 0x{value:08x}"
    for name, value in (("IRQ_SET", 0xFFFFFFFF), ("SWEEP_CTRL", 0xFFFFFFFE), ("FLUSH_CTRL", 0x7FFFFFFF)):
        await put(regs, name, value)
        read = await get(regs, name)
        assert read == 0, f"{name} reads 0x{read:08x} after a write of 0x{value:08x}"
    await put(regs, "IRQ_STATUS", 0xFFFF)

    # W1C: set status bits through IRQ_SET, clear some, and leave the others
    env.log.info("W1C: IRQ_STATUS set by IRQ_SET and cleared bit by bit")
    await put(regs, "IRQ_SET", 0xFFFFFFFF)
    status = await get(regs, "IRQ_STATUS")
    assert status == 0xFFFF, f"IRQ_STATUS reads 0x{status:08x} after IRQ_SET of every bit"
    await put(regs, "IRQ_STATUS", 0x0000A5A5)
    status = await get(regs, "IRQ_STATUS")
    assert status == 0x5A5A, f"IRQ_STATUS reads 0x{status:08x} after clearing 0xA5A5"
    await put(regs, "IRQ_STATUS", 0)
    assert await get(regs, "IRQ_STATUS") == 0x5A5A, "IRQ_STATUS changed on a write of zero"
    await put(regs, "IRQ_STATUS", 0xFFFFFFFF)
    assert await get(regs, "IRQ_STATUS") == 0
    for register, index, _ in register_map.entries():
        if register.kind == W1C:
            await put(regs, register.name, 0xFFFFFFFF, index)
            value = await get(regs, register.name, index)
            assert value == 0, f"{register.name}[{index}] reads 0x{value:08x} after clearing every bit"

    # WC on a 48-bit counter: the light-sleep cycles of bank 0 grow, a low-word write clears, a high-word write does not
    env.log.info("WC: CYCLES_LIGHT_SLEEP of bank 0 and RX_NO_DESTINATION of port 0")
    first = await regs.read_counter("CYCLES_LIGHT_SLEEP", 0)
    assert first > 0, "bank 0 counts no light-sleep cycle"
    await put(regs, "CYCLES_LIGHT_SLEEP_HIGH", 0xFFFFFFFF, 0)
    second = await regs.read_counter("CYCLES_LIGHT_SLEEP", 0)
    assert second > first, f"CYCLES_LIGHT_SLEEP went from {first} to {second} over a high-word write"
    cleared_at = env.cycle()
    await put(regs, "CYCLES_LIGHT_SLEEP", 0, 0)
    third = await regs.read_counter("CYCLES_LIGHT_SLEEP", 0)
    assert third <= env.cycle() - cleared_at + CHANGE_LIMIT, f"CYCLES_LIGHT_SLEEP reads {third} after a clear"

    # Every other bank counter clears on a write to its low word and ignores one to its high word
    env.log.info("WC: every bank counter of %d banks", env.geometry.num_banks)
    for register, index, _ in register_map.entries():
        if register.group != "bank counters" or not register.wide or (register.name, index) == ("CYCLES_LIGHT_SLEEP", 0):
            continue
        cleared_at = env.cycle()
        await put(regs, register.name, 0, index)
        await put(regs, register.name + "_HIGH", 0xFFFFFFFF, index)
        value = await regs.read_counter(register.name, index)
        assert value <= env.cycle() - cleared_at + CHANGE_LIMIT, f"{register.name}[{index}] reads {value} after a clear"

    # Any strobe clears a 48-bit counter whole
    cleared_at = env.cycle()
    await put(regs, "CYCLES_LIGHT_SLEEP", 0, 0, strobe=0x8)
    fourth = await regs.read_counter("CYCLES_LIGHT_SLEEP", 0)
    assert fourth <= env.cycle() - cleared_at + CHANGE_LIMIT, f"CYCLES_LIGHT_SLEEP reads {fourth} after a lane 3 clear"

    # WC on a 32-bit counter: one frame with an empty port map, counted within 512 cycles
    env.send(env.forwarding.frame(0, 0, 100))
    await env.wait_for(env.sources_idle, 5000, "frame sent")
    await env.cycles(512)
    assert await get(regs, "RX_NO_DESTINATION", 0) == 1
    await put(regs, "RX_NO_DESTINATION", 0x12345678, 0)
    assert await get(regs, "RX_NO_DESTINATION", 0) == 0

    # A 32-bit counter clears only the byte lanes whose strobe is high
    for _ in range(3):
        env.send(env.forwarding.frame(1, 0, 64))
    await env.wait_for(env.sources_idle, 5000, "frames sent")
    await env.cycles(512)
    assert await get(regs, "RX_NO_DESTINATION", 1) == 3
    await put(regs, "RX_NO_DESTINATION", 0xFFFFFFFF, 1, strobe=0xE)
    value = await get(regs, "RX_NO_DESTINATION", 1)
    assert value == 3, f"RX_NO_DESTINATION reads {value} after a clear of lanes 1 to 3"
    await put(regs, "RX_NO_DESTINATION", 0, 1, strobe=0x1)
    value = await get(regs, "RX_NO_DESTINATION", 1)
    assert value == 0, f"RX_NO_DESTINATION reads {value} after a clear of lane 0"
    for register, index, _ in register_map.entries():
        if register.kind == WC and register.group not in ("bank counters",):
            await put(regs, register.name, 0xFFFFFFFF, index)
            value = await get(regs, register.name, index)
            assert value == 0, f"{register.name}[{index}] reads 0x{value:08x} after a clear"


@cocotb.test()
async def byte_lanes(dut):
    env, regs = await start(dut)

    # Every strobe pattern on two 32-bit settings
    env.log.info("PSTRB: all 16 strobe patterns")
    for name in ("SWEEP_TIMEOUT", "PRESSURE"):
        current = await get(regs, name)
        for strobe in range(16):
            lanes = sum(0xFF << (8 * lane) for lane in range(4) if strobe >> lane & 1)
            value = 0x5A5A5A5A if strobe % 2 else 0xA5C3E187 ^ current
            await put(regs, name, value, strobe=strobe)
            current = (current & ~lanes) | (value & lanes)
            read = await get(regs, name)
            assert read == current, f"{name} reads 0x{read:08x} after strobe 0x{strobe:x}, expected 0x{current:08x}"
        await put(regs, name, regs.map.reset_value(name))

    # A clear bit in a lane without its strobe stays set
    await put(regs, "IRQ_SET", 0xFFFF)
    await put(regs, "IRQ_STATUS", 0xFFFF, strobe=0x2)
    status = await get(regs, "IRQ_STATUS")
    assert status == 0x00FF, f"IRQ_STATUS reads 0x{status:08x} after a clear of lane 1 only"
    await put(regs, "IRQ_STATUS", 0xFFFF)

    # A command bit in a lane without its strobe has no effect
    await put(regs, "IRQ_SET", 0x0001, strobe=0xE)
    assert await get(regs, "IRQ_STATUS") == 0, "IRQ_SET acted without its strobe"
    await put(regs, "COMMIT", 0x1, strobe=0xE)
    await env.cycles(COMMIT_CYCLES)
    status = await get(regs, "COMMIT_STATUS")
    assert status == 0, f"COMMIT_STATUS reads 0x{status:08x} after an APPLY without its strobe"

    # Write nothing with every strobe low
    env.log.info("PSTRB of zero writes nothing")
    before = await get(regs, "SWEEP_TIMEOUT")
    await put(regs, "SWEEP_TIMEOUT", 0x12345678, strobe=0)
    assert await get(regs, "SWEEP_TIMEOUT") == before

    # PPROT is ignored: every protection type writes and reads alike
    env.log.info("PPROT: all 8 protection types")
    address = regs.map.address("IRQ_ENABLE")
    for prot in range(8):
        value = 0x1111 * (prot + 1) & 0xFFFF
        await env.apb.write(address, value, prot=ApbProt(prot))
        data = await env.apb.read(address, prot=ApbProt(prot))
        read = int.from_bytes(data, "little")
        assert read == value, f"IRQ_ENABLE reads 0x{read:08x} with PPROT {prot}, 0x{value:04x} written"
    await put(regs, "IRQ_ENABLE", 0)


# Room left for reservations once SHARED_SIZE is lowered, in pages
ROOM = 1024

# Reason, register, index, field and value of one setting that the commit check refuses
REFUSALS = [
    ("R_POOL", "RESERVATION", 7, None, lambda geometry: ROOM + 1),
    ("R_RESERVE", "RESERVATION", 0, None, lambda geometry: 1),
    ("R_ALPHA", "CLASS_PROFILE", 0, "GREEN_SHIFT", lambda geometry: 4),
    ("R_ALPHA", "CLASS_PROFILE", 7, "YELLOW_SHIFT", lambda geometry: -7),
    ("R_PORT", "PORT", 0, "MAX_LENGTH", lambda geometry: 0),
    ("R_PORT", "PORT", 1, "SPEED", lambda geometry: 5),
    ("R_POWER", "MIN_AWAKE", 0, None, lambda geometry: 1),
    ("R_POWER", "MIN_AWAKE", 0, None, lambda geometry: geometry.num_banks + 1),
    ("R_POWER", "DRAIN_MARK", 0, None, lambda geometry: 0x0100),
    ("R_POWER", "PRESSURE", 0, "WINDOW", lambda geometry: 0x000F),
    ("R_POWER", "RECLAIM_SHARE", 0, None, lambda geometry: 0),
]


@cocotb.test()
async def commit_checks(dut):
    env, regs = await start(dut)
    register_map = regs.map
    geometry = env.geometry
    await put(regs, "IRQ_ENABLE", irq_bit("COMMIT_APPLIED") | irq_bit("COMMIT_REFUSED"))

    # A commit that does not lower SHARED_SIZE applies within its time and counts
    env.log.info("valid commit of ENQUEUE_BACKLOG")
    await put(regs, "ENQUEUE_BACKLOG", 0x20)
    assert await get(regs, "ACTIVE_ENQUEUE_BACKLOG") == 0x40, "active copy changed before the commit"
    await put(regs, "COMMIT", register_map.encode("COMMIT", APPLY=1))
    await env.cycles(COMMIT_CYCLES)
    fields = register_map.decode("COMMIT_STATUS", await get(regs, "COMMIT_STATUS"))
    assert fields["APPLIED"] == 1 and not (fields["REFUSED"] or fields["BUSY"] or fields["PENDING"]), fields
    assert await get(regs, "ACTIVE_ENQUEUE_BACKLOG") == 0x20
    assert await get(regs, "IRQ_STATUS") == irq_bit("COMMIT_APPLIED")
    await irq_within(env, 1)
    await put(regs, "IRQ_STATUS", irq_bit("COMMIT_APPLIED"))
    await irq_within(env, 0)

    # Make room for reservations, which lowers SHARED_SIZE on an idle block and applies at once
    shared = geometry.num_pages - 512 - ROOM
    await put(regs, "SHARED_SIZE", shared)
    status = await regs.commit()
    assert register_map.decode("COMMIT_STATUS", status)["APPLIED"] == 2, f"COMMIT_STATUS 0x{status:08x}"
    await put(regs, "IRQ_STATUS", 0xFFFF)
    applied = 2

    # Each refusal reason alone, with the active settings unchanged and the interrupt set
    for reason, name, index, field_name, value_of in REFUSALS:
        value = value_of(geometry)
        env.log.info("commit refused for %s: %s[%d] %s = %d", reason, name, index, field_name or "", value)
        saved = await get(regs, name, index)
        if field_name:
            await regs.write_fields(name, index, **{field_name: value})
        else:
            await put(regs, name, value, index)
        status = await regs.commit()
        fields = register_map.decode("COMMIT_STATUS", status)
        reasons = [name for name in ("R_POOL", "R_RESERVE", "R_ALPHA", "R_PORT", "R_POWER", "R_BUSY") if fields[name]]
        assert fields["REFUSED"] and reasons == [reason], f"COMMIT_STATUS 0x{status:08x}, reasons {reasons}"
        assert fields["APPLIED"] == applied
        assert await get(regs, "IRQ_STATUS") == irq_bit("COMMIT_REFUSED")
        await irq_within(env, 1)
        active = await get(regs, "ACTIVE_" + name, index)
        assert active == saved, f"ACTIVE_{name}[{index}] reads 0x{active:08x} after a refused commit"
        await put(regs, name, saved, index)
        await put(regs, "IRQ_STATUS", 0xFFFF)
        await irq_within(env, 0)

    # The next good APPLY clears the reason bits
    status = await regs.commit()
    fields = register_map.decode("COMMIT_STATUS", status)
    assert not fields["REFUSED"] and fields["APPLIED"] == applied + 1, f"COMMIT_STATUS 0x{status:08x}"
    assert status & 0xFF00 == 0, f"reason bits left in COMMIT_STATUS 0x{status:08x}"

    # IRQ_SET raises o_irq only through IRQ_ENABLE
    env.log.info("IRQ_SET and IRQ_ENABLE against o_irq")
    await put(regs, "IRQ_STATUS", 0xFFFF)
    await put(regs, "IRQ_ENABLE", 0)
    for bit in range(len(IRQ_BITS)):
        await put(regs, "IRQ_SET", 1 << bit)
        await ClockCycles(dut.i_clk, IRQ_DELAY + 1)
        assert int(dut.o_irq.value) == 0, f"o_irq high with IRQ_ENABLE clear, bit {bit}"
        await put(regs, "IRQ_ENABLE", 1 << bit)
        await irq_within(env, 1)
        await put(regs, "IRQ_ENABLE", 0)
        await irq_within(env, 0)
        await put(regs, "IRQ_ENABLE", 1 << bit)
        await irq_within(env, 1)
        await put(regs, "IRQ_STATUS", 1 << bit)
        await irq_within(env, 0)
        await put(regs, "IRQ_ENABLE", 0)


@cocotb.test()
async def commit_pending(dut):
    env, regs = await start(dut, watchdog=600_000)
    register_map = regs.map
    await get(regs, "ID")

    # Hold three 1,500-byte best-effort frames on queue 8, so the shared use is 72 pages
    env.log.info("filling one best-effort queue with the scheduler stopped")
    for _ in range(3):
        env.send(env.forwarding.unicast(0, 1, 1500, class_id=0))
    await env.wait_for(env.sources_idle, 20_000, "frames sent")
    await env.cycles(64)
    shared_use = await get(regs, "SHARED_USE")
    assert shared_use == 72, f"SHARED_USE reads {shared_use} with 72 cells queued"

    # Lowering SHARED_SIZE below the shared use holds the commit pending
    await put(regs, "SHARED_SIZE", 32)
    await put(regs, "COMMIT", register_map.encode("COMMIT", APPLY=1))
    await env.cycles(COMMIT_CYCLES)
    status = register_map.decode("COMMIT_STATUS", await get(regs, "COMMIT_STATUS"))
    assert status["PENDING"] and not status["REFUSED"] and status["APPLIED"] == 0, status
    assert await get(regs, "ACTIVE_SHARED_SIZE") == register_map.reset_value("SHARED_SIZE")

    # Shadow writes end with PSLVERR and change nothing, and a second APPLY is refused as busy
    env.log.info("shadow writes and APPLY while the commit is pending")
    for name, index in (("SHARED_SIZE", 0), ("RESERVATION", 7), ("PORT", 0), ("CLASS_PROFILE", 3)):
        before = await get(regs, name, index)
        response = await regs.write(name, before ^ 0x1, index)
        assert response.error, f"write of {name}[{index}] while the commit is pending ended without PSLVERR"
        assert await get(regs, name, index) == before, f"{name}[{index}] changed while pending"
    await put(regs, "COMMIT", register_map.encode("COMMIT", APPLY=1))
    await env.cycles(COMMIT_CYCLES)
    status = register_map.decode("COMMIT_STATUS", await get(regs, "COMMIT_STATUS"))
    assert status["PENDING"] and status["REFUSED"] and status["R_BUSY"], status

    # CANCEL drops it, and the old size stays active
    await put(regs, "COMMIT", register_map.encode("COMMIT", CANCEL=1))
    await env.cycles(COMMIT_CYCLES)
    status = register_map.decode("COMMIT_STATUS", await get(regs, "COMMIT_STATUS"))
    assert not status["PENDING"] and status["APPLIED"] == 0, status
    assert await get(regs, "ACTIVE_SHARED_SIZE") == register_map.reset_value("SHARED_SIZE")

    # Applied again, the commit waits until the frames have left
    await put(regs, "COMMIT", register_map.encode("COMMIT", APPLY=1))
    await env.cycles(COMMIT_CYCLES)
    status = register_map.decode("COMMIT_STATUS", await get(regs, "COMMIT_STATUS"))
    assert status["PENDING"], status
    env.scheduler.enabled = True
    await env.drain(limit=50_000)
    fields = register_map.decode("COMMIT_STATUS", await get(regs, "COMMIT_STATUS"))
    assert fields["APPLIED"] == 1 and not fields["PENDING"], fields
    assert await get(regs, "ACTIVE_SHARED_SIZE") == 32

    # Restore the reset size
    await put(regs, "SHARED_SIZE", register_map.reset_value("SHARED_SIZE"))
    status = await regs.commit()
    assert register_map.decode("COMMIT_STATUS", status)["APPLIED"] == 2


@cocotb.test()
async def apb_reset_mid_access(dut):
    env, regs = await start(dut)
    raw = RawApb(dut)
    register_map = regs.map
    address = register_map.address("SWEEP_TIMEOUT")
    old = await get(regs, "SWEEP_TIMEOUT")

    for delay in range(6):
        # Abandon a write after delay falling edges of its access phase
        new = 0x00A00000 + delay
        env.log.info("APB reset %d cycles into a write", delay)
        await raw.setup(True, address, new)
        await raw.hold(delay)
        dut.i_presetn.value = 0
        raw.idle()
        await ClockCycles(dut.i_pclk, 2)
        assert int(dut.apb_pready.value) == 0, "o_pready high during the APB reset"
        await FallingEdge(dut.i_pclk)
        dut.i_presetn.value = 1

        # The first access after the reset completes, and shows the write whole or not at all
        value = await get(regs, "SWEEP_TIMEOUT")
        assert value in (old, new), f"SWEEP_TIMEOUT reads 0x{value:08x}, written 0x{new:08x} over 0x{old:08x}"

        # No replay of the abandoned write after a later one
        await put(regs, "SWEEP_TIMEOUT", old)
        await env.cycles(64)
        assert await get(regs, "SWEEP_TIMEOUT") == old, "an abandoned write was replayed"

        # An abandoned read leaves no data for the next read
        env.log.info("APB reset %d cycles into a read", delay)
        await raw.setup(False, register_map.address("BUILD"))
        await raw.hold(delay)
        dut.i_presetn.value = 0
        raw.idle()
        await ClockCycles(dut.i_pclk, 2)
        await FallingEdge(dut.i_pclk)
        dut.i_presetn.value = 1
        assert await get(regs, "ID") == register_map.reset_value("ID"), "read returned data of an abandoned read"

    # The APB reset clears no register
    await put(regs, "IRQ_ENABLE", 0x1234)
    await env.apb_reset(3)
    assert await get(regs, "IRQ_ENABLE") == 0x1234


@cocotb.test()
async def core_reset_mid_access(dut):
    env, regs = await start(dut)
    raw = RawApb(dut)
    register_map = regs.map

    for delay in range(4):
        # A core reset in the access phase ends the access, with PSLVERR or, near the edge, normally
        await put(regs, "IRQ_ENABLE", 0x00FF)
        await put(regs, "SWEEP_TIMEOUT", 0x00300000)
        env.log.info("core reset %d cycles into a read", delay)
        await raw.setup(False, register_map.address("ID"))
        completed = await raw.hold(delay)
        await FallingEdge(dut.i_clk)
        dut.i_rst_n.value = 0
        env.model.reset()
        error, data = (False, register_map.reset_value("ID")) if completed else await raw.finish()
        assert error or data == register_map.reset_value("ID"), f"read ended without an error with 0x{data:08x}"

        # Accesses during the reset fail at once
        await ClockCycles(dut.i_pclk, 6)
        response = await regs.read("ID")
        assert response.error and response.waits == 0, f"read during core reset: {response}"
        response = await regs.write("IRQ_ENABLE", 0xFFFF)
        assert response.error and response.waits == 0, f"write during core reset: {response}"

        # Back-to-back reads from the first cycle after the release: errors first, then only successes
        await FallingEdge(dut.i_clk)
        dut.i_rst_n.value = 1
        release = env.cycle() + 1
        env.release_cycle = release
        opened = release + 18
        seen_ok = False
        while True:
            issued = env.cycle()
            response = await regs.read("ID")
            if response.error:
                assert not seen_ok, "PSLVERR after a completed access"
                late = (issued - opened) * CLOCK_PS > 4 * PCLK_PS
                assert not late, f"PSLVERR on an access issued {issued - opened} core cycles after initialization"
            else:
                assert response.data == register_map.reset_value("ID")
                seen_ok = True
                if (issued - opened) * CLOCK_PS > 4 * PCLK_PS:
                    break

        # Registers are back at their reset values
        assert await get(regs, "IRQ_ENABLE") == 0
        assert await get(regs, "SWEEP_TIMEOUT") == register_map.reset_value("SWEEP_TIMEOUT")


@pytest.mark.parametrize("which", ["small"])
@pytest.mark.parametrize("case", ["access_types", "byte_lanes", "commit_checks", "commit_pending",
                                  "apb_reset_mid_access", "core_reset_mid_access"])
def test_top_register_access(which, case):
    run_top(which, __file__, case)
