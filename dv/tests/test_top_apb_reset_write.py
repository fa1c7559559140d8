# APB resets around every phase of a register write

import sys
from pathlib import Path

import cocotb
import pytest
from cocotb.triggers import FallingEdge, RisingEdge, Timer
from cocotb.utils import get_sim_time

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

from tb.bench import run_top  # noqa: E402
from tb.env import CLOCK_PS, TopEnv  # noqa: E402
from tb.regs import RW, Registers, drive_apb_idle, drive_apb_setup, env_with_apb_clock  # noqa: E402

# i_pclk periods from a quarter of i_clk to four times i_clk, each 2 ps off the exact ratio so that the phases
# of the two clocks drift between the cases
PERIODS = {
    "quarter": 4 * CLOCK_PS + 2,
    "third": 3 * CLOCK_PS - 2,
    "equal": CLOCK_PS + 2,
    "fourfold": CLOCK_PS // 4 + 2,
}
TARGETS = (("RESERVATION", -1), ("IRQ_ENABLE", 0), ("SWEEP_TIMEOUT", 0))
ACCESS_LIMIT = 256
LONG_RESET_CYCLES = 3


class RawWrite:
    """One write on the APB pins by hand, with i_presetn pulled low at a chosen instant."""

    def __init__(self, dut, period):
        self.dut = dut
        self.period = period

    async def access(self, write, address, data=0):
        """A whole access from a falling edge, returning (error, read data, wait states)."""
        dut = self.dut
        drive_apb_setup(dut, write, address, data)
        await FallingEdge(dut.i_pclk)
        dut.apb_penable.value = 1
        for waits in range(ACCESS_LIMIT):
            await RisingEdge(dut.i_pclk)
            ready = dut.apb_pready.value
            if ready.is_resolvable and int(ready):
                error = bool(int(dut.apb_pslverr.value))
                data = int(dut.apb_prdata.value) if dut.apb_prdata.value.is_resolvable else -1
                await FallingEdge(dut.i_pclk)
                drive_apb_idle(dut)
                return error, data, waits
        raise AssertionError(f"access to 0x{address:04x} not completed within {ACCESS_LIMIT} i_pclk cycles")

    async def write_with_reset(self, address, data, when):
        """Start a write at a falling edge and assert i_presetn at when(), which awaits the chosen instant.

        The bus stays as it is until the next falling edge after the assertion, as a master clocked by i_pclk
        would hold it, and is then idle. Returns whether the write completed before the reset."""
        dut = self.dut
        state = {"completed": False, "asserted": None}

        async def bus():
            drive_apb_setup(dut, True, address, data)
            await FallingEdge(dut.i_pclk)
            if state["asserted"] is not None:
                drive_apb_idle(dut)
                return
            dut.apb_penable.value = 1
            while True:
                await RisingEdge(dut.i_pclk)
                ready = dut.apb_pready.value
                if state["asserted"] is None and ready.is_resolvable and int(ready):
                    state["completed"] = True
                await FallingEdge(dut.i_pclk)
                if state["completed"] or state["asserted"] is not None:
                    drive_apb_idle(dut)
                    return

        task = cocotb.start_soon(bus())
        await when(state)
        dut.i_presetn.value = 0
        state["asserted"] = int(get_sim_time("ps"))

        # End at the first falling edge after the assertion
        if task.done():
            await FallingEdge(dut.i_pclk)
        else:
            await task
        return state["completed"]


async def reset_and_first_read(env, raw, address, long_pulse):
    """Release i_presetn at this falling edge, or hold it a few cycles more, and read in the first cycle after the
    release."""
    dut = env.dut
    if long_pulse:
        for _ in range(LONG_RESET_CYCLES):
            await RisingEdge(dut.i_pclk)
            ready = dut.apb_pready.value
            if ready.is_resolvable and int(ready):
                env.fail("o_pready high while i_presetn is low")
        await FallingEdge(dut.i_pclk)
    dut.i_presetn.value = 1
    return await raw.access(False, address)


def reset_instants(period, waits, share, shares):
    """(label, edge, offset) of each assertion: edge counts i_pclk rising edges from the launch edge (0), and the
    offset in ps is taken from that edge. Edge None is the edge that completes the write.

    The first edges and the last ones get four offsets. Each of the targets takes its share of the edges in
    between at 1 ps on either side, so that the targets together meet every edge of the access phase."""
    eighth = period // 8
    main = {0, 1, 2, waits // 2, waits, waits + 1}
    cases = [("middle of the setup phase", 0, -period // 4)]
    for edge in range(waits + 2):
        if edge in main:
            offsets = (-eighth, -1, 1, eighth)
        elif edge % shares == share:
            offsets = (-1, 1)
        else:
            continue
        for offset in offsets:
            cases.append((f"{offset:+d} ps from edge {edge}", edge, offset))
    cases += [("1 ps before the completing edge", None, -1), ("1 ps after the completing edge", None, 1)]
    return cases


def instant(dut, period, edge, offset):
    """An awaitable for write_with_reset that waits from the start of the setup phase."""

    async def when(state):
        if edge is not None:
            # The setup phase starts at a falling edge, half a period before the launch edge
            await Timer(period // 2 + edge * period + offset, unit="ps")
            return
        # Find the completing edge from o_pready, seen just before each rising edge
        while True:
            await FallingEdge(dut.i_pclk)
            await Timer(period // 2 - 1, unit="ps")
            ready = dut.apb_pready.value
            if ready.is_resolvable and int(ready) and dut.apb_penable.value:
                if offset > 0:
                    await Timer(1 + offset, unit="ps")
                return

    return when


def writable(regs):
    """Address, register and index of every RW word."""
    return [(address, register, index) for register, index, address in regs.map.entries() if register.kind == RW]


def mask_at(regs, address):
    register, _ = regs.map.by_address[address]
    return register.mask


def farthest(words, address):
    """The RW word, other than LINK_INJECT, whose address differs from address in the most bits."""
    candidates = [word for word in words if word[0] != address and word[1].name != "LINK_INJECT"]
    return max(candidates, key=lambda word: (bin(word[0] ^ address).count("1"), -word[0]))


async def check_all(env, regs, words, expected, target, choices, label):
    """Read every RW word and check each against its expected value, the target against either choice."""
    wrong = []
    for address, register, index in words:
        response = await regs.read_address(address)
        if response.error:
            wrong.append(f"read of {register.name}[{index}] ended with PSLVERR")
            continue
        if address == target:
            if response.data not in choices:
                wrong.append(f"{register.name}[{index}] reads 0x{response.data:08x}, neither the old 0x{choices[0]:08x}"
                             f" nor the new 0x{choices[1]:08x}")
            expected[address] = response.data
        elif response.data != expected[address]:
            wrong.append(f"{register.name}[{index}] reads 0x{response.data:08x}, 0x{expected[address]:08x} expected")
    if wrong:
        env.log.error("%s: %s", label, "; ".join(wrong))
    return wrong


async def resets_around_writes(dut, name):
    period = PERIODS[name]
    env, clock = env_with_apb_clock(TopEnv, dut, watchdog=2_000_000)
    await env.start()
    await clock.set_period(period)
    regs = Registers(env)
    raw = RawWrite(dut, period)
    words = writable(regs)
    expected = {address: regs.map.reset_value(register.name, index) for address, register, index in words}
    rng = env.rng
    failures = []
    outcomes = {"old": 0, "new": 0, "completed": 0}
    env.log.info("i_pclk period %d ps (%.3f of i_clk), %d RW words", period, CLOCK_PS / period, len(words))

    for share, (target_name, target_index) in enumerate(TARGETS):
        register = regs.map[target_name]
        index = register.count - 1 if target_index < 0 else target_index
        target = register.address(index)
        mask = register.mask
        other, other_register, other_index = farthest(words, target)
        unmapped = ~target & 0xFFFC
        if regs.map.is_mapped(unmapped):
            env.fail(f"address 0x{unmapped:04x} is mapped, so it cannot stand for the previous access")

        # Measure the wait states of a plain write at this ratio
        _, _, waits = await raw.access(True, target, expected[target])
        env.log.info("%s[%d] at 0x%04x, previous access to %s[%d] at 0x%04x (%d address bits differ) or to "
                     "0x%04x, %d wait states", target_name, index, target, other_register.name, other_index, other,
                     bin(target ^ other).count("1"), unmapped, waits)

        for number, (label, edge, offset) in enumerate(reset_instants(period, waits, share, len(TARGETS))):
            new = rng.getrandbits(32)
            old = ~new & 0xFFFFFFFF
            long_pulse = number % 2 == 1
            through_unmapped = number % 4 >= 2
            case = (f"{target_name}[{index}], reset {label}, "
                    f"{'long' if long_pulse else 'short'} pulse, previous access "
                    f"{'unmapped' if through_unmapped else other_register.name}")

            # Old value in the target, then a previous access whose address and data differ from the write
            for address, value in ((target, old), (other, old)):
                error, _, _ = await raw.access(True, address, value)
                if error:
                    env.fail(f"{case}: write of 0x{value:08x} to 0x{address:04x} ended with PSLVERR")
                expected[address] = value & mask_at(regs, address)
            if through_unmapped:
                error, _, _ = await raw.access(True, unmapped, old)
                if not error:
                    env.fail(f"{case}: write to unmapped 0x{unmapped:04x} ended without PSLVERR")

            # Write with the reset at the chosen instant, then the first access after the release
            completed = await raw.write_with_reset(target, new, instant(dut, period, edge, offset))
            error, first, _ = await reset_and_first_read(env, raw, target, long_pulse)
            choices = (old & mask, new & mask)
            if error or first not in choices:
                failures.append(f"{case}: first read after the release gave 0x{first:08x}, error {error}")
                env.log.error("%s", failures[-1])

            # Every writable word, the target old or new whole, the others unchanged
            wrong = await check_all(env, regs, words, expected, target, choices, case)
            if expected[target] != first and not error:
                wrong.append(f"target changed from 0x{first:08x} to 0x{expected[target]:08x} after the first read")
            failures += [f"{case}: {text}" for text in wrong]
            outcomes["completed" if completed else "new" if expected[target] == choices[1] else "old"] += 1
            env.log.info("%s: %s, %d words checked", case,
                         "completed before the reset" if completed else
                         "taken whole" if expected[target] == choices[1] else "not taken", len(words))

    env.log.info("i_pclk period %d ps: %d writes completed before the reset, %d abandoned and taken whole, %d "
                 "abandoned and not taken, %d findings", period, outcomes["completed"], outcomes["new"],
                 outcomes["old"], len(failures))
    if failures:
        env.fail(f"{len(failures)} findings, first: " + " | ".join(failures[:3]))


def ratio_test(ratio):
    async def case(dut):
        await resets_around_writes(dut, ratio)

    return cocotb.test(name=f"resets_around_writes_{ratio}")(case)


# Register one test per clock ratio under its own name, which also picks its seed
for _ratio in PERIODS:
    globals()[f"resets_around_writes_{_ratio}"] = ratio_test(_ratio)


@pytest.mark.parametrize("which", ["small"])
@pytest.mark.parametrize("ratio", list(PERIODS))
def test_top_apb_reset_write(which, ratio):
    run_top(which, __file__, f"resets_around_writes_{ratio}")
