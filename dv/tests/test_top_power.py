# Bank power: idle settling, load step, two-bank line rate, drains and wakes around long frames

import sys
from pathlib import Path

import cocotb
import pytest

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

from model.geometry import LINK_SCRUB_KINDS, MAX_FRAME_LEN, cells_of  # noqa: E402
from tb.bench import run_top  # noqa: E402
from tb.counters import Residency, read_bank_counters, residency_mismatches  # noqa: E402
from tb.env import TopEnv  # noqa: E402
from tb.power import (BankMonitor, LoadSources, commit_power, link_figures, reset_settings,  # noqa: E402
                      wake_every_bank)
from tb.scheduler import Gates, line_cycles  # noqa: E402

IDLE_LOAD = 0.2
IDLE_FRAME = 256
SETTLE_CYCLES = 40_000
MEASURE_CYCLES = 20_000
STEP_CYCLES = 10_000
AWAKE_LIMIT = 4
LINK_PER_CELL_LIMIT = 2.0

# Requirement with all 12 ports, scaled per port on the small build
RATE_65 = 0.830
FULL_PORTS = 12
WARMUP_FRAMES = 40
MEASURED_FRAMES = 160

# The reset dwell of 4,096 cycles would make each drain take longer than these runs allow
IDLE_DWELL = 1024
CORNER_DWELL = 256

FILL_CLASS = 1
JUMBO_CLASS = 3
CUT_THROUGH_CLASS = 5
FILL_FRAME = 1024
FILL_LEFT = 192


def every_bank(env):
    return (1 << env.geometry.num_banks) - 1


async def power_bench(dut, watchdog, dwell=None, pace=False, enabled=True):
    """Start the testbench with the bank monitor, and return it with the reset power settings."""
    env = TopEnv(dut, watchdog=watchdog)
    monitor = BankMonitor(env)
    await env.start()
    await monitor.started()
    env.scheduler.enabled = enabled
    env.scheduler.pace = pace
    settings = reset_settings(env.geometry)
    if dwell is not None:
        settings = settings.with_(dwell=dwell)
    return env, monitor, settings


def crossing_frames(env, length):
    """Frames of one length from each port to its own egress port, half the ports away, over six classes."""
    ports = env.geometry.num_ports
    shift = ports // 2 + 1

    def make_frame(port, number):
        return env.forwarding.frame(port, 1 << ((port + shift) % ports), length, class_id=number % 6)

    return make_frame


async def wake_all(env, monitor, settings):
    """Commit a wake mark above the buffer and wait until every bank is awake and none is waking."""
    await commit_power(env, monitor, wake_every_bank(settings))
    banks = env.geometry.num_banks
    limit = banks * (settings.wake_latency + 256) + 4000
    await monitor.wait_until(lambda: monitor.awake == every_bank(env) and not monitor.waking, limit,
                             f"all {banks} banks awake")
    env.log.info("all %d banks awake at cycle %d after %d wakes", banks, env.cycle(), len(monitor.wakes))


async def sample_awake(env, monitor, cycles, step, label):
    samples = []
    end = env.cycle() + cycles
    while env.cycle() < end:
        await env.cycles(min(step, end - env.cycle()))
        samples.append((env.cycle(), monitor.awake_count()))
    env.log.info("%s: awake banks %s", label, " ".join(f"{cycle}:{count}" for cycle, count in samples))
    return samples


def log_links(env, label, per_cell, cells, shares):
    env.log.info("%s: %.3f link accesses per delivered cell over %d cells (scrub kinds left out), by kind %s", label,
                 per_cell, cells, shares)


@cocotb.test()
async def idle_power(dut):
    env, monitor, settings = await power_bench(dut, 160_000, dwell=IDLE_DWELL, pace=True)
    geometry = env.geometry
    ports = geometry.num_ports
    env.log.info("idle power: dwell shortened to %d cycles so that the drains fit the settling time", IDLE_DWELL)

    # Start from every bank awake, so the settling has to drain them
    residency = Residency(env)
    await wake_all(env, monitor, settings)

    # Settle at 20% load with 256-byte frames, each port to its own egress port
    sources = LoadSources(env, crossing_frames(env, IDLE_FRAME), IDLE_FRAME)
    sources.start(IDLE_LOAD)
    offered = ports * cells_of(IDLE_FRAME) * IDLE_LOAD / line_cycles(IDLE_FRAME)
    env.log.info("%.0f%% load on %d ports: %.3f cells per cycle", 100 * IDLE_LOAD, ports, offered)
    await commit_power(env, monitor, settings)
    settle_reads = cocotb.start_soon(read_bank_counters(env))
    await sample_awake(env, monitor, SETTLE_CYCLES, 2000, "settling")

    # Average awake count over the measured window, with the bank counters read at its start and end
    idle_start, idle_cycle = env.counters(), env.cycle()
    start_reads = cocotb.start_soon(read_bank_counters(env))
    await sample_awake(env, monitor, MEASURE_CYCLES, 2000, "measured window")
    idle_end, step_cycle = env.counters(), env.cycle()
    end_reads = cocotb.start_soon(read_bank_counters(env))
    window = idle_end["cycles"] - idle_start["cycles"]
    average = (idle_end["awake_sum"] - idle_start["awake_sum"]) / window
    idle_stall = idle_end["dry_stall"] - idle_start["dry_stall"]
    env.log.info("awake banks at %.0f%% load: %.2f of %d on average over %d cycles (limit %d), %d drains and %d "
                 "shutdowns so far", 100 * IDLE_LOAD, average, geometry.num_banks, window, AWAKE_LIMIT,
                 len(monitor.drains), len(monitor.shutdowns))
    idle_links = link_figures(env, idle_start, idle_end, idle_cycle, step_cycle)
    log_links(env, "idle window", *idle_links)

    # Bank counters once more as soon as the last reads are done, so that wakes of the step fall between two reads
    async def read_and_stop():
        while not end_reads.done():
            await env.cycles(16)
        reads = await read_bank_counters(env)
        await env.cycles(4)
        residency.stop()
        return reads

    step_reads = cocotb.start_soon(read_and_stop())

    # Step to line rate on every port
    sources.load = 1.0
    wakes_before = len(monitor.wakes)
    env.log.info("step to line rate on every port at cycle %d", step_cycle)
    await sample_awake(env, monitor, STEP_CYCLES, 250, "step")
    step_end, end_cycle = env.counters(), env.cycle()
    step_stall = step_end["dry_stall"] - idle_end["dry_stall"]
    step_links = link_figures(env, idle_end, step_end, step_cycle, end_cycle)

    env.log.info("step: %d wakes, %d cycles with alloc_stall high and no bank available (%d in the idle window)",
                 len(monitor.wakes) - wakes_before, step_stall, idle_stall)
    log_links(env, "step window", *step_links)

    sources.stop()
    await env.drain(limit=80_000)

    # Bank residency counters against the bank states seen over the settling, the measured window and the step
    reads = [await settle_reads, await start_reads, await end_reads, await step_reads]
    residency_wrong = []
    for label, first, last in (("settling", reads[0], reads[1]), ("measured window", reads[1], reads[2]),
                               ("step", reads[2], reads[3])):
        wrong, lines = residency_mismatches(residency, first, last)
        residency_wrong += [f"{label}: {line}" for line in wrong]
        env.log.info("residency over the %s, counter change (observed band): %s", label, "; ".join(lines))
    env.log.info("residency: %d changes of the bank states followed", residency.transitions())
    stats = env.model.stats
    env.log.info("%d frames offered, %d lost to MAC FIFO overflow, %d copies delivered", sources.sent + sources.lost,
                 sources.lost, stats.get("delivered", 0))

    assert sources.lost == 0, f"{sources.lost} frames lost to MAC FIFO overflow"
    assert stats.get("delivered", 0) == stats.get("copies_queued", 0)
    assert not residency_wrong, "bank residency counters differ from the bank states: " + "; ".join(residency_wrong)
    assert average <= AWAKE_LIMIT, f"{average:.2f} banks awake on average at 20% load, limit {AWAKE_LIMIT}"
    assert idle_links[0] <= LINK_PER_CELL_LIMIT, f"{idle_links[0]:.3f} link accesses per cell at 20% load"
    assert step_links[0] <= LINK_PER_CELL_LIMIT, f"{step_links[0]:.3f} link accesses per cell after the step"


@cocotb.test()
async def two_bank_line_rate_65(dut):
    env, monitor, _ = await power_bench(dut, 400_000, pace=True)
    ports = env.geometry.num_ports

    # Only the two minimum banks are awake out of reset
    await env.cycles(4)
    start_awake = int(env.top.bank_awake.value)
    env.log.info("banks awake at the start: 0x%x", start_awake)
    assert start_awake == 0x3, f"banks 0x{start_awake:x} awake at the start, only banks 0 and 1 expected"

    # Every port at line rate with 65-byte frames
    length = 65
    make_frame = crossing_frames(env, length)
    samples = []

    async def timeline():
        while True:
            await env.cycles(200)
            samples.append((env.cycle(), monitor.awake_count()))

    sampler = cocotb.start_soon(timeline())
    start = env.counters()
    lost = await env.line_rate(make_frame, WARMUP_FRAMES)
    window_start = env.counters()
    lost += await env.line_rate(make_frame, MEASURED_FRAMES)
    window_end = env.counters()
    await env.drain(limit=50_000)
    end = env.counters()
    sampler.cancel()
    env.log.info("awake banks: %s", " ".join(f"{cycle}:{count}" for cycle, count in samples))

    # Rates over the measured window, which can cut one frame per port at each end
    target = RATE_65 * ports / FULL_PORTS
    cycles = window_end["cycles"] - window_start["cycles"]
    tolerance = ports * cells_of(length) / cycles
    write_rate = (window_end["writes"] - window_start["writes"]) / cycles
    read_rate = (sum(window_end["reads"]) - sum(window_start["reads"])) / cycles
    stall = window_end["dry_stall"] - window_start["dry_stall"]
    env.log.info("measured over %d cycles: %.3f data writes and %.3f data reads per cycle (target %.3f, window "
                 "tolerance %.3f), %d wakes, %d cycles with alloc_stall high and no bank available", cycles,
                 write_rate, read_rate, target, tolerance, len(monitor.wakes), stall)

    # Link accesses over the whole run
    cells = sum(cells_of(len(delivery.copy.expected)) for delivery in env.model.deliveries)
    links = {kind: end["links"][kind] - start["links"][kind] for kind in end["links"]}
    budget = sum(count for kind, count in links.items() if kind not in LINK_SCRUB_KINDS)
    log_links(env, "whole run", budget / cells, cells, {kind: round(count / cells, 3) for kind, count in links.items()})

    assert lost == 0, f"{lost} frames lost to MAC FIFO overflow"
    assert budget <= LINK_PER_CELL_LIMIT * cells, f"{budget / cells:.3f} link accesses per delivered cell"
    assert min(write_rate, read_rate) >= target - tolerance, \
        f"cell rate {write_rate:.3f} in, {read_rate:.3f} out, target {target:.3f}"


async def fill_below_highest(env, monitor, sources, destinations, min_awake):
    """Hold frames until the allocatable banks under the highest one keep fewer free pages than FILL_LEFT,
    with more banks awake than the minimum, so that the highest one may drain."""
    geometry = env.geometry
    sent = 0
    while True:
        below = monitor.awake_banks()[:-1]
        free_below = monitor.free_in(below)
        if free_below <= FILL_LEFT and monitor.awake_count() > min_awake:
            break
        if sent > geometry.num_pages - 2 * geometry.pages_per_bank:
            env.fail(f"{sent} cells held and still {free_below} free pages under the highest awake bank")
        for number, src in enumerate(sources):
            dst = destinations[(number + sent) % len(destinations)]
            env.send(env.forwarding.frame(src, 1 << dst, FILL_FRAME, class_id=FILL_CLASS))
            sent += cells_of(FILL_FRAME)
        await env.wait_for(env.sources_idle, 20_000, "held frames taken")
        await env.cycles(64)
        await monitor.wait_until(lambda: not monitor.waking, 4000, "no bank waking")
    env.log.info("%d cells held: awake 0x%x, %d free pages in banks %s under bank %d, live pages per bank %s", sent,
                 monitor.awake, monitor.free_in(monitor.awake_banks()[:-1]), monitor.awake_banks()[:-1],
                 monitor.highest_awake(), monitor.live)


@cocotb.test()
async def drain_under_cut_through(dut):
    env, monitor, settings = await power_bench(dut, 300_000, dwell=CORNER_DWELL, enabled=False)
    ports = env.geometry.num_ports
    scheduler = env.scheduler
    env.log.info("drain under a cut-through writer: dwell shortened to %d cycles", CORNER_DWELL)
    await commit_power(env, monitor, settings)

    # Hold frames until a long frame must spill into the highest awake bank
    writer = 0
    copies = (1, 2)
    scheduler.gates = Gates(always=(CUT_THROUGH_CLASS,))
    scheduler.enabled = True
    destinations = [port for port in range(ports) if port not in copies]
    await fill_below_highest(env, monitor, range(1, ports), destinations, settings.min_awake)

    # Cut-through frame to two ports, granted while it is written
    target = monitor.highest_awake()
    spec = env.forwarding.frame(writer, sum(1 << port for port in copies), MAX_FRAME_LEN, class_id=CUT_THROUGH_CLASS,
                                cut_through=True)
    source = env.sources[writer]
    monitor.start_recording()
    env.send(spec)
    await monitor.wait_until(lambda: any(bank == target for _, bank in monitor.recording) or source.idle(), 10_000,
                             f"a page of the cut-through frame in bank {target}")
    source.pause = True
    in_target = sum(1 for _, bank in monitor.recording if bank == target)
    if not in_target:
        env.fail(f"the cut-through frame was written without a page in bank {target}")
    env.log.info("cut-through writer paused at cycle %d after %d cells, %d of them in bank %d", env.cycle(),
                 len(monitor.recording), in_target, target)

    # Release the held frames, so the banks under the target empty and the target drains
    scheduler.gates = Gates(always=(FILL_CLASS, CUT_THROUGH_CLASS))
    await monitor.wait_until(lambda: monitor.draining >> target & 1, 40_000, f"bank {target} draining")
    drain_cycle = env.cycle()
    written = len(monitor.recording)
    env.log.info("bank %d draining at cycle %d with the writer at cell %d of %d", target, drain_cycle, written,
                 cells_of(MAX_FRAME_LEN))
    assert not source.idle() and written < cells_of(MAX_FRAME_LEN), "the writer finished before the drain"

    # Let the writer finish into other banks
    source.pause = False
    await env.wait_for(source.idle, 20_000, "cut-through frame taken")
    await env.cycles(64)
    later = [bank for cycle, bank in monitor.stop_recording() if cycle >= drain_cycle]
    env.log.info("%d cells written after the drain started, in banks %s", len(later), sorted(set(later)))
    assert later, "no cell of the cut-through frame was written after the drain started"

    await env.drain(limit=60_000)
    await monitor.wait_until(lambda: not monitor.awake >> target & 1, 20_000, f"bank {target} shut down")
    env.log.info("bank %d shut down at cycle %d, live pages per bank %s", target, env.cycle(), monitor.live)

    # The frame leaves whole on both ports
    sent = [delivery for delivery in env.model.deliveries if delivery.copy.frame.user.stream == spec.stream]
    assert sorted(delivery.copy.port for delivery in sent) == list(copies), "cut-through copies missing"
    assert all(not delivery.copy.abort and len(delivery.copy.expected) == MAX_FRAME_LEN for delivery in sent)


async def write_alone(env, monitor, src, dst):
    """Write one jumbo frame with no other frame arriving, and return its banks and the bank states around it."""
    drains = len(monitor.drains)
    wakes = len(monitor.wakes)
    throughout = monitor.allocatable()
    source = env.sources[src]
    monitor.start_recording()
    env.send(env.forwarding.frame(src, 1 << dst, MAX_FRAME_LEN, class_id=JUMBO_CLASS))
    await env.cycles(8)
    while not source.idle():
        throughout &= monitor.allocatable()
        await env.cycles(8)
    await env.cycles(64)
    used = 0
    for _, bank in monitor.stop_recording():
        used |= 1 << bank
    record = {"used": used, "throughout": throughout, "drains": len(monitor.drains) - drains,
              "wakes": len(monitor.wakes) - wakes}
    env.log.info("jumbo frame %d to %d: banks used 0x%x, allocatable throughout 0x%x, %d drains and %d wakes "
                 "started during it", src, dst, used, throughout, record["drains"], record["wakes"])
    return record


@cocotb.test()
async def jumbo_across_banks(dut):
    env, monitor, settings = await power_bench(dut, 400_000, dwell=CORNER_DWELL)
    geometry = env.geometry
    ports = geometry.num_ports
    scheduler = env.scheduler
    env.log.info("jumbo frames across banks: dwell shortened to %d cycles", CORNER_DWELL)

    # Drain from every bank awake down to the minimum while jumbo frames are written
    await wake_all(env, monitor, settings)
    await commit_power(env, monitor, settings)
    records = []
    at_minimum = 0
    while at_minimum < 2:
        number = len(records)
        records.append(await write_alone(env, monitor, number % ports, (number + 1) % ports))
        if monitor.awake_count() <= settings.min_awake:
            at_minimum += 1
        if len(records) > 4 * geometry.num_banks:
            env.fail(f"still {monitor.awake_count()} banks awake after {len(records)} jumbo frames")

    # Hold jumbo frames until the awake banks fill and wake others
    scheduler.gates = Gates(always=[class_id for class_id in range(8) if class_id != JUMBO_CLASS])
    held = 0
    limit = 2 * geometry.pages_per_bank // cells_of(MAX_FRAME_LEN) + 3
    while held < limit:
        number = len(records)
        records.append(await write_alone(env, monitor, number % ports, (number + 1) % ports))
        held += 1
        last = records[-1]
        if last["wakes"] and any(_spans(record) for record in records):
            break
    scheduler.gates = Gates(always=range(8))
    await env.drain(limit=100_000)

    stats = env.model.stats
    spanning = [record for record in records if _spans(record)]
    env.log.info("%d jumbo frames, %d spanning every bank allocatable throughout their write, %d with a drain and "
                 "%d with a wake during their write, %d shutdowns", len(records), len(spanning),
                 sum(1 for record in records if record["drains"]), sum(1 for record in records if record["wakes"]),
                 len(monitor.shutdowns))
    assert stats.get("delivered", 0) == stats.get("copies_queued", 0) == len(records)
    assert spanning, "no jumbo frame spanned every allocatable bank"
    assert any(record["drains"] for record in records), "no drain started while a jumbo frame was written"
    assert any(record["wakes"] for record in records), "no wake started while a jumbo frame was written"


def _spans(record):
    throughout = record["throughout"]
    return bin(throughout).count("1") >= 2 and throughout & ~record["used"] == 0


@pytest.mark.parametrize("which", ["small", "large"])
def test_top_idle_power(which):
    run_top(which, __file__, "idle_power")


@pytest.mark.parametrize("which", ["small", "large"])
def test_top_two_bank_line_rate_65(which):
    run_top(which, __file__, "two_bank_line_rate_65")


@pytest.mark.parametrize("which", ["small"])
def test_top_drain_under_cut_through(which):
    run_top(which, __file__, "drain_under_cut_through")


@pytest.mark.parametrize("which", ["small"])
def test_top_jumbo_across_banks(which):
    run_top(which, __file__, "jumbo_across_banks")


# The same tests on a build for macros that need two cycles after light sleep before an access
WAKE_2 = {"ISM_LIGHT_SLEEP_WAKE": 2}


@pytest.mark.parametrize("which", ["small", "large"])
def test_top_idle_power_wake_2(which):
    run_top(which, __file__, "idle_power", defines=WAKE_2)


@pytest.mark.parametrize("which", ["small", "large"])
def test_top_two_bank_line_rate_65_wake_2(which):
    run_top(which, __file__, "two_bank_line_rate_65", defines=WAKE_2)


@pytest.mark.parametrize("which", ["small"])
def test_top_drain_under_cut_through_wake_2(which):
    run_top(which, __file__, "drain_under_cut_through", defines=WAKE_2)


@pytest.mark.parametrize("which", ["small"])
def test_top_jumbo_across_banks_wake_2(which):
    run_top(which, __file__, "jumbo_across_banks", defines=WAKE_2)
