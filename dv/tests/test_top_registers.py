# Register port: error responses, wait states and reset values

import random
import sys
from pathlib import Path

import cocotb
import pytest
from cocotb.triggers import ClockCycles, FallingEdge, RisingEdge

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

from tb.bench import run_top  # noqa: E402
from tb.env import CLOCK_PS, PCLK_PS, TopEnv  # noqa: E402
from tb.regs import RW, RegisterMap, Registers  # noqa: E402

ID = 0x0000
FREE_PAGES = 0x0014
IRQ_ENABLE = 0x0044
UNMAPPED = [0x0002, 0x0028, 0x002C, 0x0030, 0x004C, 0x00A0, 0x0110, 0x01BC, 0x0214, 0x0288, 0x104C, 0x1100,
            0x2000, 0x3400, 0x4018, 0x401C, 0x5000, 0x8054, 0x807C, 0xC000, 0xFFFC]
UNALIGNED = [0x0001, 0x0003, 0x0042, 0x1021, 0x4402, 0x8003]
MAPPED_WAIT_LIMIT = (6 * PCLK_PS + 8 * CLOCK_PS) // PCLK_PS


def unmapped_runs(register_map):
    """Runs of unmapped word addresses over the whole address space, as (first, last)."""
    runs = []
    first = None
    for address in range(0, 0x10000, 4):
        if register_map.is_mapped(address):
            if first is not None:
                runs.append((first, address - 4))
                first = None
        elif first is None:
            first = address
    if first is not None:
        runs.append((first, 0xFFFC))
    return runs


def unmapped_addresses(register_map):
    """Fixed gaps and unaligned addresses, the first entry past the build's count of every block, and the first,
    the last and one drawn word of every unmapped run."""
    rng = random.Random(f"unmapped {register_map.geometry.name}")
    addresses = list(UNMAPPED) + list(UNALIGNED)
    for register in register_map.registers:
        if register.count > 1:
            addresses.append(register.offset + register.stride * register.count)
    for first, last in unmapped_runs(register_map):
        addresses += [first, last, rng.randrange(first, last + 4, 4)]
    addresses = [address for address in dict.fromkeys(addresses) if not register_map.is_mapped(address)]
    return addresses


def expected_reset(register_map, register, index):
    """Reset value, or None for a register that moves on an idle block and is checked by rule."""
    if register.group == "bank counters" or register.name in ("BANK_LIGHT_SLEEP", "LINK_LIGHT_SLEEP"):
        return None
    return register.reset_value(index)


class WaitCounter:
    """Counts i_pclk edges of the access phase that end without o_pready."""

    def __init__(self, dut):
        self.dut = dut
        self.waits = []
        self.current = 0
        cocotb.start_soon(self._run())

    async def _run(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.i_pclk)
            if dut.apb_psel.value and dut.apb_penable.value:
                if dut.apb_pready.value:
                    self.waits.append(self.current)
                    self.current = 0
                else:
                    self.current += 1


@cocotb.test()
async def error_responses(dut):
    env = TopEnv(dut, watchdog=50_000)
    await env.start()
    counter = WaitCounter(dut)
    regs = Registers(env)
    apb = env.apb

    # Unmapped and unaligned addresses end with PSLVERR in the first access cycle
    register_map = RegisterMap(env.geometry)
    addresses = unmapped_addresses(register_map)
    env.log.info("%d unmapped and unaligned addresses over %d unmapped runs", len(addresses),
                 len(unmapped_runs(register_map)))
    for number, address in enumerate(addresses):
        response = await regs.read_address(address)
        assert response.error and response.data == 0, f"read of 0x{address:04x}: {response}"
        response = await regs.write_address(address, 0xFFFFFFFF)
        assert response.error, f"write of 0x{address:04x} ended without PSLVERR"
        if number % 200 == 199:
            env.log.info("%d of %d addresses done", number + 1, len(addresses))
    assert counter.waits and not any(counter.waits), f"wait states {counter.waits}"

    # The failed writes changed no register that can be written
    changed = []
    for register, index, _ in register_map.entries():
        if register.kind == RW or register.name in ("IRQ_STATUS", "COMMIT_STATUS"):
            response = await regs.read(register.name, index)
            expected = register.reset_value(index)
            if response.error or response.data & ~register.volatile != expected & ~register.volatile:
                changed.append(f"{register.name}[{index}] reads 0x{response.data:08x}")
    env.log.info("writable registers after the failed writes: %d changed", len(changed))
    assert not changed, "failed writes took effect: " + "; ".join(changed[:8])

    # Every access during core reset and initialization ends the same way
    env.log.info("accesses while the core is in reset and initializing")
    await FallingEdge(dut.i_clk)
    dut.i_rst_n.value = 0
    env.model.reset()
    await ClockCycles(dut.i_pclk, 8)
    count = len(counter.waits)
    for address in (ID, FREE_PAGES, IRQ_ENABLE):
        await apb.read(address, error_expected=True)
    await apb.write(IRQ_ENABLE, 1, error_expected=True)
    assert not any(counter.waits[count:]), f"wait states {counter.waits[count:]}"
    await env.release_core()
    assert int(dut.o_irq.value) == 0


@cocotb.test()
async def reset_values(dut):
    env = TopEnv(dut, watchdog=400_000)
    await env.start()
    regs = Registers(env)
    register_map = regs.map
    geometry = env.geometry
    wrong = []

    # Read every mapped word once, counters low word first
    env.log.info("reading %d mapped words of the %s build", len(register_map.by_address), geometry.name)
    values = {}
    for register, index, address in register_map.entries():
        response = await regs.read_address(address)
        if response.error:
            wrong.append(f"{register.name}[{index}] at 0x{address:04x} ended with PSLVERR")
            if len(wrong) >= 8:
                break
            continue
        values[(register.name, index)] = response.data
        expected = expected_reset(register_map, register, index)
        if expected is not None and response.data != expected:
            wrong.append(f"{register.name}[{index}] at 0x{address:04x} reads 0x{response.data:08x}, "
                         f"expected 0x{expected:08x}")
    env.log.info("%d words read, %d wrong", len(values), len(wrong))
    assert not wrong, "\n".join(wrong)

    # Light sleep only of awake banks, and every bank counter below the cycles since the release
    awake = values[("BANK_AWAKE", 0)]
    light_sleep = values[("BANK_LIGHT_SLEEP", 0)]
    assert light_sleep & ~awake == 0, f"banks 0x{light_sleep:x} in light sleep, awake 0x{awake:x}"
    elapsed = env.cycle() - env.release_cycle
    for register in register_map.registers:
        if register.group == "bank counters":
            for index in range(register.count):
                value = values[(register.name, index)]
                assert value <= elapsed, f"{register.name}[{index}] reads {value} after {elapsed} cycles"
    for bank in range(geometry.num_banks):
        total = 0
        for name in ("CYCLES_ACTIVE", "CYCLES_LIGHT_SLEEP", "CYCLES_OFF", "CYCLES_WAKING"):
            total += await regs.read_counter(name, bank)
        elapsed = env.cycle() - env.release_cycle
        assert elapsed // 2 < total <= elapsed, f"bank {bank} counts {total} cycles in all after {elapsed}"

    # Every mapped access completes within the wait-state limit
    waits = [transfer.waits for transfer in regs.transfers]
    env.log.info("wait states of mapped accesses: at most %d, limit %d", max(waits), MAPPED_WAIT_LIMIT)
    assert max(waits) <= MAPPED_WAIT_LIMIT, f"wait states {max(waits)} above {MAPPED_WAIT_LIMIT}"


@pytest.mark.parametrize("which", ["small"])
def test_top_register_errors(which):
    run_top(which, __file__, "error_responses")


@pytest.mark.parametrize("which", ["small", "large"])
def test_top_register_reset_values(which):
    run_top(which, __file__, "reset_values")
