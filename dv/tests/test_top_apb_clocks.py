# Back-to-back register accesses at four APB clock ratios

import sys
from pathlib import Path

import cocotb
import pytest

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

from tb.bench import run_top  # noqa: E402
from tb.env import CLOCK_PS, TopEnv  # noqa: E402
from tb.regs import Access, BackToBackApb, RegisterMap, env_with_apb_clock  # noqa: E402

# i_pclk against i_clk. Each period is 2 ps off the exact ratio, so the clock phases drift through every offset
# over the run.
RATIOS = ((0.25, 4 * CLOCK_PS + 2), (0.5, 2 * CLOCK_PS + 2), (2, CLOCK_PS // 2 + 2), (4, CLOCK_PS // 4 + 2))
ROUNDS = 40
SPACED_CYCLES = 3
ID_VALUE = 0x49534D01
PATTERNS = (0x00000000, 0xFFFFFFFF, 0x12345678, 0xA5A5A5A5, 0x5A5A5A5A)


def access_list(register_map, rng):
    """Writes and read-backs of a setting and of IRQ_ENABLE, mixed with reads of fixed registers."""
    timeout = register_map.address("SWEEP_TIMEOUT")
    enable = register_map.address("IRQ_ENABLE")
    accesses = []
    for _ in range(ROUNDS):
        pattern = rng.choice(PATTERNS) ^ rng.getrandbits(32)
        accesses += [
            Access(True, timeout, pattern),
            Access(False, timeout, expect=pattern),
            Access(False, register_map.address("ID"), expect=ID_VALUE),
            Access(True, enable, pattern & 0xFFFF),
            Access(False, enable, expect=pattern & 0xFFFF),
            Access(False, register_map.address("FREE_PAGES"), expect=register_map.geometry.num_pages),
            Access(False, register_map.address("CYCLES_ACTIVE", rng.randrange(register_map.geometry.num_banks))),
        ]
    accesses.append(Access(True, enable, 0))
    return accesses


def worst_by_register(register_map, done):
    worst = {}
    for item in done:
        register, _ = register_map.by_address[item.access.address]
        worst[register.name] = max(worst.get(register.name, 0), item.waits)
    return worst


@cocotb.test()
async def back_to_back_at_clock_ratios(dut):
    env, clock = env_with_apb_clock(TopEnv, dut, watchdog=400_000)
    await env.start()
    register_map = RegisterMap(env.geometry)
    results = []
    failures = []

    for ratio, period in RATIOS:
        await clock.set_period(period)
        limit_ps = 6 * period + 8 * CLOCK_PS
        for spacing in (0, SPACED_CYCLES):
            label = f"i_pclk at {ratio} x i_clk, " + ("back to back" if not spacing else f"{spacing} idle cycles apart")
            accesses = access_list(register_map, env.rng)
            env.log.info("%s: period %d ps (%.3f of i_clk), %d accesses", label, period, CLOCK_PS / period,
                         len(accesses))
            done = await BackToBackApb(dut, spacing=spacing).run(accesses)

            # Data and errors
            wrong = []
            for item in done:
                access = item.access
                if item.error:
                    wrong.append(f"access to 0x{access.address:04x} ended with PSLVERR")
                elif access.expect is not None and item.data != access.expect:
                    wrong.append(f"read of 0x{access.address:04x} returned 0x{item.data:08x}, expected "
                                 f"0x{access.expect:08x}")
            gaps = [later.start_ps - earlier.end_ps for earlier, later in zip(done, done[1:])]
            if not spacing and max(gaps) > 2 * period:
                wrong.append(f"accesses {max(gaps)} ps apart, so not back to back")

            # Wait of each access against 6 i_pclk cycles plus 8 i_clk cycles
            waits = [item.waits for item in done]
            worst = max(waits)
            mean = sum(waits) / len(waits)
            over = [item for item in done if item.waits * period > limit_ps]
            by_register = worst_by_register(register_map, done)
            env.log.info("%s: o_pready low for %.1f i_pclk cycles on average, at most %d (%.1f ns), limit %.1f "
                         "cycles (%.1f ns), %d over; worst by register %s", label, mean, worst,
                         worst * period / 1000, limit_ps / period, limit_ps / 1000, len(over), by_register)
            for item in over[:2]:
                register, index = register_map.by_address[item.access.address]
                wrong.append(f"{'write' if item.access.write else 'read'} of {register.name}[{index}] waited "
                             f"{item.waits} i_pclk cycles ({item.waits * period / 1000:.1f} ns), limit "
                             f"{limit_ps / 1000:.1f} ns")
            results.append((label, mean, worst, limit_ps / period, len(over), len(done)))
            if wrong:
                # Carry on with the other cases and fail at the end
                env.log.error("%s: %s", label, "; ".join(wrong[:8]))
                failures.append(f"{label}: " + "; ".join(wrong[:3]))

    for label, mean, worst, limit, over, count in results:
        env.log.info("%s: mean %.1f, worst %d, limit %.1f i_pclk cycles, %d of %d over", label, mean, worst, limit,
                     over, count)
    if failures:
        env.fail(" | ".join(failures))


@pytest.mark.parametrize("which", ["small"])
def test_top_apb_clocks(which):
    run_top(which, __file__, "back_to_back_at_clock_ratios")
