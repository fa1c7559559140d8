# Leak sweep: under multicast traffic with slow reclaim, blocked by an old frame, and after a core reset

import itertools
import sys
from pathlib import Path

import cocotb
import pytest

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

from model.geometry import BEATS_PER_CELL  # noqa: E402
from model.pages import Injection  # noqa: E402
from tb.admission import check_idle_accounts, hold_ports  # noqa: E402
from tb.bench import run_top  # noqa: E402
from tb.errors import COUNTER_DELAY, ErrorsEnv  # noqa: E402

SLOW_RECLAIM = 255
SHORT_TIMEOUT = 3_000

# Cycles per cell of the broken frame's source, then shares of cycles with a beat offered
CELL_PERIODS = (10, 12, 14, 15, 16, 17, 18, 20, 22, 24, 28, 32, 40, 48)
BEAT_SHARES = (0.15, 0.2, 0.25, 0.3, 0.35, 0.4)


async def leak(env, label, src, destinations, cells, at, held=()):
    """Leave the pages of a frame behind an injected double-bit link. Return how many."""
    spec, pages, frame = await env.injected_frame(src, destinations, cells, at, held=held)
    leaked = await env.release_broken(frame, destinations, held=held)
    env.log.info("%s: %d pages left in epoch %d", label, len(leaked), frame.epoch)
    return len(leaked)


@cocotb.test()
async def sweep_under_multicast(dut):
    env = ErrorsEnv(dut, watchdog=2_000_000)
    await env.start()
    await env.setting("SCRUB_INTERVAL", 0)
    await env.setting("RECLAIM_SHARE", SLOW_RECLAIM)
    env.scheduler.enabled = True
    env.scheduler.request_share = 0.6
    reports = []

    for round_number in range(2):
        # Pages left behind by a lone walker and by reclaim, in the epoch before the sweep
        leaked = await leak(env, f"round {round_number} lone", 1, [4], 9, 2)
        leaked += await leak(env, f"round {round_number} multicast", 2, [0, 3, 5], 11, 4)
        await env.check_pages(f"round {round_number} before the sweeps", leaked)

        # Repeated sweeps while multicast frames wait for slow reclaim, with backpressure on the walkers
        # Keep the egress below its capacity, or old frames wait behind full queues far longer than a sweep should
        env.set_backpressure(0.8)
        stop = env.background(60, multicast=0.5, longest=1000)
        await env.cycles(3_000)
        for number in range(3):
            status = await env.sweep(f"round {round_number} sweep {number}")
            reports.append((round_number, number, status["FREED"]))
            await env.cycles(env.rng.randint(200, 1500))
        stop()
        env.set_backpressure(1.0)
        await env.drain(limit=200_000)
        await env.check_pages(f"round {round_number} after the sweeps", 0)
    env.log.info("pages freed per sweep (round, sweep, freed): %s", reports)
    env.finish()


@cocotb.test()
async def sweep_blocked(dut):
    env = ErrorsEnv(dut, watchdog=1_500_000)
    await env.start()
    await env.setting("SCRUB_INTERVAL", 0)
    await env.write("SWEEP_TIMEOUT", SHORT_TIMEOUT)
    env.scheduler.enabled = True
    waiting = 5

    # A leak and an old-epoch frame on a queue that the scheduler does not serve
    leaked = await leak(env, "before the blocked sweep", 1, [4], 10, 3)
    hold_ports(env, [waiting])
    env.send(env.forwarding.unicast(2, waiting, 900, class_id=2))
    await env.wait_for(env.sources_idle, 5_000, "held frame sent")
    await env.cycles(500)

    # The sweep waits for that frame until its timeout, and frees nothing
    start = env.cycle()
    await env.sweep("held frame", blocked=True)
    env.log.info("sweep blocked after %d cycles with a timeout of %d", env.cycle() - start, SHORT_TIMEOUT)

    # The leak and the held frame are both still allocated
    env.catch_up()
    allocated = await env.read("AUDIT_ALLOCATED")
    env.log.info("after the blocked sweep: AUDIT_ALLOCATED %d, %d pages in the ledger, %d of them leaked", allocated,
                 len(env.ledger.allocated), len(env.ledger.leaked))
    if allocated != len(env.ledger.allocated) or len(env.ledger.leaked) != leaked:
        env.fail(f"after the blocked sweep: AUDIT_ALLOCATED {allocated}, ledger {len(env.ledger.allocated)} "
                 f"allocated and {len(env.ledger.leaked)} leaked, {leaked} leaked before")

    # Once the frame has left, later sweeps recover the leak
    hold_ports(env, [])
    await env.drain_leaving(leaked, leaked, limit=60_000)
    await env.write("SWEEP_TIMEOUT", 0x00100000)
    for number in range(2):
        await env.sweep(f"after the release, sweep {number}")
        if not env.ledger.leaked:
            break
    await env.check_pages("after the later sweeps", 0)
    env.finish()


@cocotb.test()
async def sweep_after_reset(dut):
    env = ErrorsEnv(dut, watchdog=1_500_000)
    await env.start()
    rng = env.rng
    ports = env.geometry.num_ports
    env.scheduler.enabled = True

    # Many pages allocated across the banks when the core is reset, so the page state holds stale marks
    env.log.info("frames held on three ports up to the core reset")
    hold_ports(env, [0, 1, 2])
    for number in range(90):
        env.send(env.forwarding.unicast(rng.randrange(ports), number % 3, rng.randint(800, 1500), class_id=0))
    env.random_frames(4 * ports, destinations=[3, 4, 5])
    await env.wait_for(env.sources_idle, 100_000, "frames sent")
    await env.cycles(1_000)
    env.catch_up()
    marks = list(env.ledger.high_water)
    env.log.info("highest index allocated per bank before the reset: %s, %d pages allocated", marks,
                 len(env.ledger.allocated))
    hold_ports(env, [])
    for source in env.sources:
        source.clear()
    await env.core_reset()

    # A little traffic after the reset keeps the bump pointers low
    await env.setting("SCRUB_INTERVAL", 0)
    env.random_frames(3 * ports, longest=600)
    await env.drain(limit=60_000)
    env.catch_up()
    env.log.info("highest index allocated per bank after the reset: %s", env.ledger.high_water)

    # Nothing was leaked since the reset, so the sweep frees nothing, above the bump pointers least of all
    for number in range(2):
        status = await env.sweep(f"after the reset, sweep {number}")
        if status["FREED"] or env.ledger.frees["sweep"]:
            env.fail(f"sweep {number} after the reset freed {status['FREED']} pages")
    await env.cycles(COUNTER_DELAY)
    env.random_frames(6 * ports)
    await env.drain(limit=60_000)
    await env.check_pages("end", 0)
    env.finish()


async def pages_back(env, label, limit=SHORT_TIMEOUT):
    """Wait for every page to be free, then read the page and account registers. Return the faults found."""
    total = env.geometry.num_pages
    waited = 0
    while env.free_count() != total and waited < limit:
        await env.cycles(32)
        waited += 32
    await env.cycles(COUNTER_DELAY)
    readings = {name: await env.read(name) & 0xFFFF for name in ("AUDIT_ALLOCATED", "UNCHARGED_PAGES", "SHARED_USE")}
    readings["allocated"] = env.allocated_pages()
    env.log.info("%s: %s", label, readings)
    return {name: value for name, value in readings.items() if value}


@cocotb.test()
async def automatic_sweep_late_pages(dut):
    env = ErrorsEnv(dut, watchdog=2_000_000)

    # The block starts each sweep by itself, which the page ledger cannot follow, so the pages are checked at the
    # registers and the free count instead
    env.catch_up = lambda: None
    await env.start()
    await env.setting("SCRUB_INTERVAL", 0)
    await env.write("SWEEP_AUTO", 1)
    env.scheduler.enabled = True
    rng = env.rng
    src, dest = 1, 4
    paces = [("cell", period) for period in CELL_PERIODS] + [("share", share) for share in BEAT_SHARES]

    for round_number, (kind, pace) in enumerate(paces):
        # A lone cut-through frame whose first link is written with a double-bit error
        length = rng.randint(1500, 3000)
        label = f"round {round_number}"
        spec = env.forwarding.unicast(src, dest, length, class_id=2, cut_through=True)
        await env.clear_irqs()
        injection = Injection("chain", True)
        await env.arm(injection)
        env.model.break_chain(spec.stream, (length + 63) // 64, 1)
        if kind == "cell":
            env.sources[src].set_pause_generator(itertools.cycle([False] * BEATS_PER_CELL
                                                                 + [True] * (pace - BEATS_PER_CELL)))
            pacing = f"one cell every {pace} cycles"
        else:
            env.set_ingress_gaps(pace, [src])
            pacing = f"a beat in {pace:.0%} of cycles"
        env.log.info("%s: lone cut-through frame of %d bytes to port %d, %s", label, length, dest, pacing)
        env.send(spec)

        # The walk stops on the link and the block sweeps while the writer still stores
        await env.wait_for(env.sources_idle, 40_000, f"{label}: frame sent")
        env.set_ingress_gaps(1.0, [src])
        await env.wait_fired(injection)
        await env.wait_settled(20_000)
        env.flush_sinks()
        start = env.cycle()
        while (status := await env.fields("SWEEP_STATUS"))["BUSY"]:
            if env.cycle() - start > 40_000:
                env.fail(f"{label}: sweep still busy after 40000 cycles")
            await env.cycles(128)
        seen = await env.irqs()
        env.log.info("%s: SWEEP_STATUS %s, interrupts %s", label, status, sorted(seen))
        if not {"WALK_UNCORRECTABLE", "SWEEP_DONE"} <= seen:
            env.defer(f"{label}: interrupts {sorted(seen)} after the broken walk, no automatic sweep done")

        # Every page of the broken frame is back once the sweep is done
        faults = await pages_back(env, f"{label}, after the automatic sweep")
        if faults:
            env.defer(f"{label}: with {pacing}, the automatic sweep left {faults}")

            # Sweep again by hand, so that the next round starts clean
            await env.write("SWEEP_CTRL", 1)
            while (await env.fields("SWEEP_STATUS"))["BUSY"]:
                await env.cycles(128)
            left = await pages_back(env, f"{label}, after a sweep by hand")
            if left:
                env.fail(f"{label}: a sweep by hand left {left}")

    await env.drain(limit=60_000)
    await check_idle_accounts(env)
    env.finish()


@pytest.mark.parametrize("which", ["small"])
def test_top_sweep_under_multicast(which):
    run_top(which, __file__, "sweep_under_multicast")


@pytest.mark.parametrize("which", ["small"])
def test_top_sweep_blocked(which):
    run_top(which, __file__, "sweep_blocked")


@pytest.mark.parametrize("which", ["small"])
def test_top_sweep_after_reset(which):
    run_top(which, __file__, "sweep_after_reset")


@pytest.mark.parametrize("which", ["small"])
def test_top_automatic_sweep_late_pages(which):
    run_top(which, __file__, "automatic_sweep_late_pages")
