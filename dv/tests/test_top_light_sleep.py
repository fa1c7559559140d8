# Light sleep of idle data banks

import sys
from pathlib import Path

import cocotb
import pytest

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

from model.counters import VISIBLE_CYCLES  # noqa: E402
from model.geometry import cells_of  # noqa: E402
from tb.admission import registers  # noqa: E402
from tb.bench import run_top  # noqa: E402
from tb.env import TopEnv  # noqa: E402
from tb.power import LoadSources  # noqa: E402
from tb.scheduler import line_cycles  # noqa: E402

# Reset value of LIGHT_SLEEP_IDLE
LIGHT_SLEEP_IDLE = 64

LOW_LOAD = 0.05
LOW_FRAME = 256
LOW_CYCLES = 30_000
SAMPLE_STEP = 500
IDLE_CYCLES = 4_000
BURST_FRAMES = 12
BURST_LENGTHS = (64, 65, 200, 1518)


async def read_word(env, name, index=0):
    response = await registers(env).read(name, index)
    if response.error:
        env.fail(f"read of {name}[{index}] ended with PSLVERR")
    return response.data


async def read_residency(env, banks):
    """CYCLES_ACTIVE and CYCLES_LIGHT_SLEEP of each bank."""
    layer = registers(env)
    values = {}
    for bank in banks:
        values[bank] = (await layer.read_counter("CYCLES_ACTIVE", bank),
                        await layer.read_counter("CYCLES_LIGHT_SLEEP", bank))
    return values


def cached_banks(env):
    """Banks whose free-page cache holds a page, from the allocator's observation net."""
    return int(env.top.alloc_available.value)


def crossing_frames(env, lengths):
    ports = env.geometry.num_ports
    shift = ports // 2 + 1

    def make_frame(port, number):
        length = lengths[(port + number) % len(lengths)]
        return env.forwarding.frame(port, 1 << ((port + shift) % ports), length, class_id=number % 6)

    return make_frame


def check_nothing_lost(env, lost, label):
    stats = env.model.stats
    env.log.info("%s: %d copies queued, %d delivered, %d refused, %d frames lost to MAC FIFO overflow", label,
                 stats.get("copies_queued", 0), stats.get("delivered", 0), stats.get("copies_refused", 0), lost)
    assert lost == 0, f"{label}: {lost} frames lost to MAC FIFO overflow"
    assert stats.get("copies_refused", 0) == 0, f"{label}: copies refused"
    assert stats.get("delivered", 0) == stats.get("copies_queued", 0), f"{label}: copies not delivered"


@cocotb.test()
async def light_sleep_out_of_reset(dut):
    env = TopEnv(dut, watchdog=40_000)
    await env.start()

    # Read the bank state at once, well before any bank has been idle for the setting
    first_light = await read_word(env, "BANK_LIGHT_SLEEP")
    first_cycle = env.edge_after_release(env.cycle())
    env.log.info("BANK_LIGHT_SLEEP reads 0x%x at edge %d after the reset", first_light, first_cycle)
    assert first_cycle < LIGHT_SLEEP_IDLE, f"first read took until edge {first_cycle}"
    assert first_light == 0, f"banks 0x{first_light:x} in light sleep {first_cycle} edges after the reset"

    # Idle awake banks holding cached free pages go to light sleep
    await env.cycles(4 * LIGHT_SLEEP_IDLE)
    awake = await read_word(env, "BANK_AWAKE")
    light = await read_word(env, "BANK_LIGHT_SLEEP")
    cached = cached_banks(env)
    env.log.info("idle: BANK_AWAKE 0x%x, BANK_LIGHT_SLEEP 0x%x, banks with cached free pages 0x%x", awake, light,
                 cached)
    assert awake & cached == awake, f"awake banks 0x{awake:x}, only 0x{cached:x} hold cached free pages"
    assert light == awake, f"idle awake banks 0x{awake:x}, in light sleep 0x{light:x}"

    # Per-bank residency: awake for the idle setting, then in light sleep
    await env.cycles(VISIBLE_CYCLES)
    banks = [bank for bank in range(env.geometry.num_banks) if awake >> bank & 1]
    first = await read_residency(env, banks)
    await env.cycles(2000)
    second = await read_residency(env, banks)
    for bank in banks:
        active, asleep = first[bank]
        grown = second[bank][1] - asleep
        env.log.info("bank %d: CYCLES_ACTIVE %d, CYCLES_LIGHT_SLEEP %d, light sleep grew by %d", bank, active,
                     asleep, grown)
        assert LIGHT_SLEEP_IDLE // 2 <= active <= 2 * LIGHT_SLEEP_IDLE, \
            f"bank {bank} active for {active} cycles out of reset, idle setting {LIGHT_SLEEP_IDLE}"
        assert second[bank][0] == active, f"bank {bank} active again while idle"
        assert grown >= 2000, f"bank {bank}: CYCLES_LIGHT_SLEEP grew by {grown} over 2,000 idle cycles"


@cocotb.test()
async def light_sleep_at_low_load(dut):
    env = TopEnv(dut, watchdog=200_000)
    await env.start()
    env.scheduler.enabled = True
    env.scheduler.pace = True
    ports = env.geometry.num_ports
    banks = range(env.geometry.num_banks)

    # Frames keep arriving at a low load while the awake banks are sampled
    sources = LoadSources(env, crossing_frames(env, (LOW_FRAME, )), LOW_FRAME)
    offered = ports * cells_of(LOW_FRAME) * LOW_LOAD / line_cycles(LOW_FRAME)
    env.log.info("%.0f%% load on %d ports: %.4f cells per cycle", 100 * LOW_LOAD, ports, offered)
    start = await read_residency(env, banks)
    sources.start(LOW_LOAD)
    samples = 0
    light_samples = 0
    end_cycle = env.cycle() + LOW_CYCLES
    while env.cycle() < end_cycle:
        await env.cycles(SAMPLE_STEP)
        awake = await read_word(env, "BANK_AWAKE")
        light = await read_word(env, "BANK_LIGHT_SLEEP")
        samples += 1
        light_samples += bool(light & awake)
        assert light & ~awake == 0, f"banks 0x{light:x} in light sleep, awake only 0x{awake:x}"
    sources.stop()
    env.log.info("low load: %d frames sent, awake banks in light sleep in %d of %d samples", sources.sent,
                 light_samples, samples)
    await env.drain(limit=40_000)
    check_nothing_lost(env, sources.lost, "low load")
    end = await read_residency(env, banks)
    grown = {bank: end[bank][1] - start[bank][1] for bank in banks}
    env.log.info("low load: CYCLES_LIGHT_SLEEP grew by %s", grown)
    assert light_samples > samples // 2, f"light sleep seen in {light_samples} of {samples} samples only"
    awake = await read_word(env, "BANK_AWAKE")
    for bank in banks:
        if awake >> bank & 1:
            assert grown[bank] > LOW_CYCLES // 4, f"bank {bank}: CYCLES_LIGHT_SLEEP grew by {grown[bank]}"

    # A burst at line rate on every port after a long idle loses nothing
    await env.cycles(IDLE_CYCLES)
    awake = await read_word(env, "BANK_AWAKE")
    light = await read_word(env, "BANK_LIGHT_SLEEP")
    env.log.info("after %d idle cycles: BANK_AWAKE 0x%x, BANK_LIGHT_SLEEP 0x%x", IDLE_CYCLES, awake, light)
    assert light == awake, f"idle awake banks 0x{awake:x}, in light sleep 0x{light:x}"
    lost = await env.line_rate(crossing_frames(env, BURST_LENGTHS), BURST_FRAMES)
    await env.drain(limit=60_000)
    check_nothing_lost(env, lost, "burst after idle")


@pytest.mark.parametrize("which", ["small"])
def test_top_light_sleep_out_of_reset(which):
    run_top(which, __file__, "light_sleep_out_of_reset")


@pytest.mark.parametrize("which", ["small"])
def test_top_light_sleep_at_low_load(which):
    run_top(which, __file__, "light_sleep_at_low_load")


# The same tests on a build for macros that need two cycles after light sleep before an access
WAKE_2 = {"ISM_LIGHT_SLEEP_WAKE": 2}


@pytest.mark.parametrize("which", ["small"])
def test_top_light_sleep_out_of_reset_wake_2(which):
    run_top(which, __file__, "light_sleep_out_of_reset", defines=WAKE_2)


@pytest.mark.parametrize("which", ["small"])
def test_top_light_sleep_at_low_load_wake_2(which):
    run_top(which, __file__, "light_sleep_at_low_load", defines=WAKE_2)
