# Register port: error responses, wait states and reset values

import sys
from pathlib import Path

import cocotb
import pytest
from cocotb.triggers import ClockCycles, FallingEdge, RisingEdge

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

from tb.bench import run_top  # noqa: E402
from tb.env import TopEnv  # noqa: E402

ID = 0x0000
BUILD = 0x0004
FREE_PAGES = 0x0014
IRQ_ENABLE = 0x0044
SHARED_SIZE = 0x1020
ID_VALUE = 0x49534D01
BUILD_VALUES = {"large": 0x0B10080C, "small": 0x0A080806}
UNMAPPED = [0x0002, 0x0030, 0x004C, 0x0288, 0x104C, 0x5000, 0xC000, 0xFFFC]
PORT_COUNTERS = 0x4000
PORT_STRIDE = 0x20
MAPPED_WAIT_LIMIT_PCLK = 6
MAPPED_WAIT_LIMIT_CLK = 8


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
    apb = env.apb

    # Unmapped and unaligned addresses end with PSLVERR in the first access cycle
    env.log.info("unmapped and unaligned accesses")
    for address in UNMAPPED + [PORT_COUNTERS + PORT_STRIDE * env.geometry.num_ports]:
        data = await apb.read(address, error_expected=True)
        assert int.from_bytes(data, "little") == 0, f"read of 0x{address:04x} returned data"
        await apb.write(address, 0xFFFFFFFF, error_expected=True)
    assert counter.waits and not any(counter.waits), f"wait states {counter.waits}"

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
    env = TopEnv(dut, watchdog=50_000)
    await env.start()
    counter = WaitCounter(dut)
    apb = env.apb
    apb.timeout_max = 64
    geometry = env.geometry

    # Mapped registers complete without an error and show their reset values
    expected = {
        ID: ID_VALUE,
        BUILD: BUILD_VALUES[geometry.name],
        FREE_PAGES: geometry.num_pages,
        SHARED_SIZE: geometry.num_pages - 512,
        IRQ_ENABLE: 0,
    }
    for address, value in expected.items():
        data = int.from_bytes(await apb.read(address), "little")
        env.log.info("register 0x%04x reads 0x%08x, expected 0x%08x", address, data, value)
        assert data == value, f"register 0x{address:04x} reads 0x{data:08x}, expected 0x{value:08x}"

    # A write takes effect, byte lanes follow PSTRB
    await apb.write(IRQ_ENABLE, 0x0000FFFF, strb=0x1)
    data = int.from_bytes(await apb.read(IRQ_ENABLE), "little")
    assert data == 0xFF, f"IRQ_ENABLE reads 0x{data:08x} after a write of lane 0"
    limit = MAPPED_WAIT_LIMIT_PCLK + MAPPED_WAIT_LIMIT_CLK
    assert max(counter.waits) <= limit, f"wait states {counter.waits}"


@pytest.mark.parametrize("which", ["small"])
def test_top_register_errors(which):
    run_top(which, __file__, "error_responses")


@pytest.mark.xfail(reason="register file not in the RTL yet: every access ends with PSLVERR", strict=False)
@pytest.mark.parametrize("which", ["small"])
def test_top_register_reset_values(which):
    run_top(which, __file__, "reset_values")
