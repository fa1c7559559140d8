# Light sleep of link banks while reclaim runs at a share of 1

import sys
from pathlib import Path

import cocotb
import pytest

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

from model.counters import VISIBLE_CYCLES  # noqa: E402
from model import queue_of  # noqa: E402
from model.geometry import CELL_BYTES, LINK_KINDS  # noqa: E402
from tb.admission import check_idle_accounts, hold_ports, register  # noqa: E402
from tb.bench import run_top  # noqa: E402
from tb.power import LinkSleepMonitor, commit_settings  # noqa: E402
from tb.flush import flush, wait_flush, write_flush  # noqa: E402
from tb.review_env import ReviewEnv  # noqa: E402

RECLAIM_SHARE = 1
LINK_READ_LATENCY = 2
IDLE = 8
FRAME_CELLS = 50
FRAMES = 44
PAIR = (0, 1)
FILL_AWAKE = 4
CLASS_ID = 2
WINDOW = 64
MEASURE_CYCLES = 800
STARTED_FREES = 40

# Four banks hold the frames, and the others are woken after them, so they see no access of their own. The frames
# stay below the shared threshold of their two queues, where admission is exact.
LOW_WAKE_MARK = 133
NO_PRESSURE = 0xFFFF << 16 | 0xFFFF
LONG_DWELL = 0xFFFFFF

# One chain at a time issues its next read only after the previous one returns
GUARANTEED_RATE = 1 / (RECLAIM_SHARE + LINK_READ_LATENCY + 1)


class ReclaimReads:
    """Link accesses of each bank and reclaim's link reads, at every edge."""

    def __init__(self, env):
        self.env = env
        self.banks = env.geometry.num_banks
        self.first_access = [None] * self.banks
        self.last_access = [None] * self.banks
        self.accesses = [0] * self.banks
        self.reclaim_reads = [0] * self.banks
        self.running = True
        cocotb.start_soon(self._run())

    async def _run(self):
        env = self.env
        top = env.top
        reclaim_code = LINK_KINDS.index("reclaim_read")
        while self.running:
            await env.edge
            valid = top.link_access_valid.value
            if not valid.is_resolvable or not int(valid):
                continue
            valid = int(valid)
            kinds = int(top.link_access_kind.value)
            for bank in range(self.banks):
                if valid >> bank & 1:
                    self.accesses[bank] += 1
                    self.last_access[bank] = env.cycle()
                    if self.first_access[bank] is None:
                        self.first_access[bank] = env.cycle()
                    if kinds >> (3 * bank) & 7 == reclaim_code:
                        self.reclaim_reads[bank] += 1


def predicted_sleep(monitor, reads, first, last):
    """Light-sleep cycles of one bank between two cycles that its accesses allow, by bank. Before a bank's first
    access the monitor cannot tell its state, so those cycles count as allowed sleep."""
    allowed = []
    for bank in range(monitor.banks):
        known_from = reads.first_access[bank]
        if known_from is None:
            known_from = last + 1
        allowed.append(sum(1 for cycle, states in monitor.history if first <= cycle <= last
                           and (cycle < known_from or states >> bank & 1)))
    return allowed


async def read_counters(env):
    """Low word of CYCLES_LINK_LIGHT_SLEEP of every bank, with the cycles at which its read started and ended. A
    test run stays far below 2^32 cycles, so the high word is not read."""
    values = []
    for bank in range(env.geometry.num_banks):
        start = env.cycle()
        value = await register(env, "CYCLES_LINK_LIGHT_SLEEP", bank)
        values.append((value, start, env.cycle()))
    return values


@cocotb.test()
async def reclaim_share_one_light_sleep(dut):
    env = ReviewEnv(dut, watchdog=400_000)
    await env.start()
    geometry = env.geometry
    ports = geometry.num_ports
    banks = geometry.num_banks
    reclaim_source = ports

    # Set share 1, short light-sleep idle and four banks
    await commit_settings(env, RECLAIM_SHARE=RECLAIM_SHARE, LIGHT_SLEEP_IDLE=IDLE, SCRUB_INTERVAL=0,
                          WAKE_MARK=LOW_WAKE_MARK, PRESSURE=NO_PRESSURE, DWELL=LONG_DWELL, MIN_AWAKE=FILL_AWAKE)

    # Queue multicast frames on one port pair
    env.scheduler.enabled = True
    hold_ports(env, range(ports))
    first, second = PAIR
    senders = [port for port in range(ports) if port not in PAIR]
    alloc_mark = len(env.pages.alloc_log)
    for number in range(FRAMES):
        env.send(env.forwarding.frame(senders[number % len(senders)], 1 << first | 1 << second,
                                      FRAME_CELLS * CELL_BYTES - 3, class_id=CLASS_ID))
    await env.wait_for(env.sources_idle, 200_000, "frames queued")
    await env.cycles(400)
    index_bits = (geometry.pages_per_bank - 1).bit_length()
    used = sorted({page >> index_bits for _, page in env.pages.alloc_log[alloc_mark:]})
    env.log.info("%d frames of %d cells queued for ports %d and %d, in banks %s", FRAMES, FRAME_CELLS, first, second,
                 used)

    # Wake the other banks
    await commit_settings(env, MIN_AWAKE=banks)
    await env.wait_for(lambda: int(env.top.bank_awake.value) == (1 << banks) - 1
                       and not int(env.top.bank_waking.value), 20_000, "every bank awake", step=32)
    idle = [bank for bank in range(banks) if bank not in used]
    env.log.info("every bank awake at cycle %d, banks %s hold no page", env.cycle(), idle)
    if not idle:
        env.fail("every bank holds pages of the frames, so no link bank is idle")
    sleep = LinkSleepMonitor(env, IDLE)
    reads = ReclaimReads(env)
    await env.cycles(4 * IDLE)

    # Flush the first port's copies, then the second port's. The second flush hands the frames to reclaim as fast as
    # it takes them, and the counters are read while it waits.
    _, flush_status = await flush(env, queue_of(first, CLASS_ID))
    if flush_status["removed"] != FRAMES:
        env.fail(f"flush of port {first} removed {flush_status['removed']} copies, {FRAMES} queued")
    frees_mark = len(env.pages.free_log)
    _, flushed_at = await write_flush(env, queue_of(second, CLASS_ID))
    await env.wait_for(lambda: sum(1 for _, source, _ in env.pages.free_log[frees_mark:] if source == reclaim_source)
                       >= STARTED_FREES, 20_000, "reclaim under way")
    status = await register(env, "STATUS")
    before = await read_counters(env)
    await env.cycles(MEASURE_CYCLES)
    after = await read_counters(env)
    status_after = await register(env, "STATUS")
    flush_status = await wait_flush(env, queue_of(second, CLASS_ID), limit=100_000)
    done = env.cycle()
    if flush_status["removed"] != FRAMES:
        env.fail(f"flush of port {second} removed {flush_status['removed']} copies, {FRAMES} queued")

    # Check reclaim stayed busy
    frees = [cycle for cycle, source, _ in env.pages.free_log[frees_mark:] if source == reclaim_source]
    inside = [cycle for cycle in frees if before[0][1] <= cycle <= after[-1][2]]
    gaps = [later - earlier for earlier, later in zip(inside, inside[1:])]
    env.log.info("STATUS.RECLAIM_BUSY %d before and %d after the window, %d reclaim frees in it, longest gap %s, "
                 "second flush written at cycle %d and seen done at %d", status & 1, status_after & 1, len(inside),
                 max(gaps, default=None), flushed_at, done)
    if not status & 1 or not status_after & 1 or not inside or max(gaps) > WINDOW:
        env.fail("reclaim was not busy through the whole measuring window, so the case was not reached")

    # Compare each bank's residency
    # A bank that holds pages but sees no access up to the window's end holds none of reclaim's slotted reads, so it
    # must sleep through the window as an idle bank does. Reclaim follows the frames in release order, and the banks
    # that take the last frames see their first reclaim read only after the window.
    failures = []
    for bank in range(banks):
        grown = after[bank][0] - before[bank][0]
        span_low = after[bank][1] - VISIBLE_CYCLES - before[bank][2]
        span_high = after[bank][2] - before[bank][1]
        reclaim_reads = reads.reclaim_reads[bank]
        first_access = reads.first_access[bank]
        quiet = first_access is None or first_access > after[bank][2]
        if bank in idle or quiet:
            least = max(0, span_low - IDLE)
            state = "idle" if bank in idle else "in use, no access yet"
            env.log.info("bank %d, %s: CYCLES_LINK_LIGHT_SLEEP grew by %d over a window of %d to %d cycles, %d "
                         "accesses", bank, state, grown, span_low, span_high, reads.accesses[bank])
            if bank in idle and reads.accesses[bank]:
                failures.append(f"bank {bank} holds no page but saw {reads.accesses[bank]} link accesses")
            elif not least <= grown <= span_high:
                failures.append(f"unaccessed link bank {bank} slept {grown} cycles over a window of {span_low} to "
                                f"{span_high} cycles while reclaim was busy, at least {least} expected")
        else:
            predicted = predicted_sleep(sleep, reads, before[bank][1], after[bank][2])[bank]
            env.log.info("bank %d, in use: CYCLES_LINK_LIGHT_SLEEP grew by %d, at most %d predicted from its "
                         "accesses, %d accesses, %d reclaim reads", bank, grown, predicted,
                         reads.accesses[bank], reclaim_reads)
            if grown > predicted + 2 * (sleep.transitions[bank] + 1):
                failures.append(f"link bank {bank} slept {grown} cycles, more than the {predicted} its accesses "
                                f"allow")

    # Measure the share while frames wait
    busy = [cycle for cycle in frees if flushed_at + WINDOW <= cycle < done - 2 * WINDOW]
    windows = [sum(1 for cycle in busy if begin <= cycle < begin + WINDOW)
               for begin in range(flushed_at + WINDOW, done - 3 * WINDOW, WINDOW)]
    span = done - 3 * WINDOW - flushed_at
    rate = len(busy) / span if span > 0 else 0.0
    need = int(WINDOW * GUARANTEED_RATE) - 1
    env.log.info("reclaim frees per cycle while frames waited for it: %.3f over %d cycles (guaranteed %.3f), fewest "
                 "in a window of %d cycles %s, need %d; reclaim reads per bank %s", rate, span, GUARANTEED_RATE,
                 WINDOW, min(windows, default=None), need, reads.reclaim_reads)
    if not windows:
        failures.append("the second flush ended too soon to measure reclaim's share")
    elif rate < GUARANTEED_RATE or min(windows) < need:
        failures.append(f"reclaim freed {rate:.3f} pages per cycle with frames waiting and {min(windows)} in its "
                        f"slowest window of {WINDOW} cycles, guaranteed {GUARANTEED_RATE:.3f} and {need}")

    # Measure the idle banks with reclaim idle
    await env.wait_for(lambda: env.free_count() == geometry.num_pages, 40_000, "every page free", step=64)
    await env.cycles(4 * IDLE)
    quiet_before = await read_counters(env)
    await env.cycles(MEASURE_CYCLES)
    quiet_after = await read_counters(env)
    for bank in idle:
        grown = quiet_after[bank][0] - quiet_before[bank][0]
        least = quiet_after[bank][1] - VISIBLE_CYCLES - quiet_before[bank][2]
        env.log.info("bank %d, idle with reclaim idle: CYCLES_LINK_LIGHT_SLEEP grew by %d, at least %d expected",
                     bank, grown, least)
        if grown < least:
            failures.append(f"idle link bank {bank} slept {grown} cycles with reclaim idle, at least {least} "
                            f"expected")
    reads.running = False
    sleep.stop()

    await commit_settings(env, MIN_AWAKE=2)
    await env.drain(limit=100_000)
    await check_idle_accounts(env)
    if failures:
        env.fail(f"{len(failures)} checks failed: " + " | ".join(failures[:4]))
    env.log.info("reclaim at share 1 with light sleep: %s", env.model.stats)


@pytest.mark.parametrize("which", ["small"])
def test_top_reclaim_share_one_light_sleep(which):
    run_top(which, __file__, "reclaim_share_one_light_sleep")
