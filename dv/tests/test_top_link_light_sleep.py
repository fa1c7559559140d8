# Light sleep of idle link banks

import sys
from pathlib import Path

import cocotb
import pytest

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

from model.counters import VISIBLE_CYCLES  # noqa: E402
from tb.admission import register, registers  # noqa: E402
from tb.bench import run_top  # noqa: E402
from tb.env import TopEnv  # noqa: E402
from tb.power import LinkSleepMonitor, clear_link_counters, commit_settings, read_link_counters  # noqa: E402

# Reset value of LIGHT_SLEEP_IDLE
RESET_IDLE = 64
IDLE = 100
SCRUB_SPREAD = 300
QUIET_CYCLES = 4_000
SAMPLE_STEP = 150
SPREAD_CYCLES = 8_000

# Cycles before a status read over which the predicted state must hold for the read to be compared, for the
# entry into and exit from light sleep
STATUS_MARGIN = 8


def touch_banks(env, frames=12):
    """Broadcast frames through every port, which write and read the link entries of every awake bank."""
    ports = env.geometry.num_ports
    for number in range(frames):
        src = number % ports
        env.send(env.forwarding.frame(src, (1 << ports) - 1, 64 * env.rng.randint(2, 12) - 5,
                                      class_id=number % 6))


async def check_status(env, monitor):
    """Compare LINK_LIGHT_SLEEP with the monitor's prediction for every bank that is sure and whose predicted
    state held over the whole read. Return the differences and the number of banks compared."""
    before = env.cycle()
    value = await register(env, "LINK_LIGHT_SLEEP")
    after = env.cycle()
    window = [states for cycle, states in monitor.history if before - STATUS_MARGIN <= cycle <= after]
    wrong = []
    compared = 0
    for bank in range(env.geometry.num_banks):
        seen = {states >> bank & 1 for states in window}
        if not monitor.sure(bank) or len(seen) != 1:
            continue
        compared += 1
        expected = seen.pop()
        if (value >> bank & 1) != expected:
            wrong.append(f"LINK_LIGHT_SLEEP 0x{value:x} read from cycle {before} to {after}: bank {bank} "
                         f"{'' if expected else 'not '}expected in light sleep")
    if value & ~monitor.awake:
        wrong.append(f"LINK_LIGHT_SLEEP 0x{value:x}: banks 0x{value & ~monitor.awake:x} in light sleep but not awake")
    return wrong, compared


class Findings:
    """Failed checks, kept so that the later parts still run, and the registers that ended with PSLVERR."""

    def __init__(self, env):
        self.env = env
        self.failures = []
        self.unmapped = set()

    def fail(self, message):
        self.env.log.error("%s (the test goes on and fails at its end)", message)
        self.failures.append(message)

    async def read(self, name, index=0):
        response = await registers(self.env).read(name, index)
        if response.error:
            if name not in self.unmapped:
                self.fail(f"read of {name}[{index}] ended with PSLVERR")
            self.unmapped.add(name)
            return None
        return response.data

    def finish(self):
        if self.failures:
            self.env.fail(f"{len(self.failures)} checks failed, first: " + " | ".join(self.failures[:4]))
        self.env.log.info("every check passed")


async def read_counters(env, findings):
    if "CYCLES_LINK_LIGHT_SLEEP" in findings.unmapped:
        return None
    response = await registers(env).read("CYCLES_LINK_LIGHT_SLEEP", 0)
    if response.error:
        findings.fail("read of CYCLES_LINK_LIGHT_SLEEP[0] ended with PSLVERR")
        findings.unmapped.add("CYCLES_LINK_LIGHT_SLEEP")
        return None
    return await read_link_counters(env)


@cocotb.test()
async def link_light_sleep(dut):
    env = TopEnv(dut, watchdog=200_000)
    await env.start()
    banks = env.geometry.num_banks
    findings = Findings(env)

    # Reset values, read at once, before any bank has been idle for the reset setting
    link = await findings.read("LINK_LIGHT_SLEEP")
    edge = env.edge_after_release(env.cycle())
    auto = await findings.read("SWEEP_AUTO")
    awake = await register(env, "BANK_AWAKE")
    env.log.info("LINK_LIGHT_SLEEP %s at edge %d, SWEEP_AUTO %s, BANK_AWAKE 0x%x", link, edge, auto, awake)
    if edge >= RESET_IDLE:
        env.fail(f"first read of LINK_LIGHT_SLEEP ended at edge {edge}, too late to see its reset value")
    if link:
        findings.fail(f"LINK_LIGHT_SLEEP reads 0x{link:x} at edge {edge} after the reset")
    if auto:
        findings.fail(f"SWEEP_AUTO reads 0x{auto:x} after the reset")
    counters = await read_counters(env, findings)
    for bank, (value, _, end) in enumerate(counters or []):
        # The bank can sleep only once it has been idle for the reset setting since the release
        allowed = max(0, env.edge_after_release(end) - RESET_IDLE) if awake >> bank & 1 else 0
        env.log.info("bank %d: CYCLES_LINK_LIGHT_SLEEP %d at edge %d, at most %d", bank, value,
                     env.edge_after_release(end), allowed)
        if value > allowed:
            findings.fail(f"CYCLES_LINK_LIGHT_SLEEP of bank {bank} reads {value}, at most {allowed} after the reset")

    # Idle awake link banks sleep under the reset setting
    await env.cycles(4 * RESET_IDLE)
    link = await findings.read("LINK_LIGHT_SLEEP")
    env.log.info("idle at cycle %d: LINK_LIGHT_SLEEP %s, BANK_AWAKE 0x%x", env.cycle(), link, awake)
    if link is not None and link != awake:
        findings.fail(f"idle awake link banks 0x{awake:x}, in light sleep 0x{link:x}")

    # With the setting at 0, an access takes every awake link bank out of light sleep for good
    env.log.info("LIGHT_SLEEP_IDLE 0: traffic and scrubber passes touch every awake link bank")
    monitor = LinkSleepMonitor(env, 0)
    await commit_settings(env, LIGHT_SLEEP_IDLE=0, SCRUB_INTERVAL=1)
    env.scheduler.enabled = True
    touch_banks(env)
    await env.drain(limit=40_000)
    passes = await register(env, "SCRUB_PASSES")
    await env.wait_for(lambda: all(monitor.known[bank] for bank in range(banks) if monitor.awake >> bank & 1),
                       20_000, "an access in every awake link bank")
    await commit_settings(env, SCRUB_INTERVAL=0)
    env.log.info("link accesses per bank %s, SCRUB_PASSES %d, awake 0x%x", monitor.accesses, passes, monitor.awake)

    # Nothing sleeps, idle or not, and no counter moves
    await env.cycles(VISIBLE_CYCLES)
    if "CYCLES_LINK_LIGHT_SLEEP" not in findings.unmapped:
        await clear_link_counters(env)
    samples = 0
    asleep = []
    end = env.cycle() + QUIET_CYCLES
    while env.cycle() < end:
        await env.cycles(SAMPLE_STEP)
        link = await findings.read("LINK_LIGHT_SLEEP")
        data = await register(env, "BANK_LIGHT_SLEEP")
        samples += 1
        if link or data:
            asleep.append((env.cycle(), link, data))
        if samples == 8:
            touch_banks(env, 4)
    await env.drain(limit=40_000)
    await env.cycles(VISIBLE_CYCLES)
    counters = await read_counters(env, findings)
    values = [value for value, _, _ in counters or []]
    env.log.info("LIGHT_SLEEP_IDLE 0: %d samples, %d with a bank in light sleep, CYCLES_LINK_LIGHT_SLEEP %s",
                 samples, len(asleep), values)
    for cycle, link, data in asleep[:2]:
        findings.fail(f"LIGHT_SLEEP_IDLE 0 at cycle {cycle}: LINK_LIGHT_SLEEP {link}, BANK_LIGHT_SLEEP 0x{data:x}")
    if any(values):
        findings.fail(f"CYCLES_LINK_LIGHT_SLEEP {values} with LIGHT_SLEEP_IDLE at 0")
    monitor.stop()

    # A nonzero setting: first quiet, then with a scrubber read now and then in each bank
    await commit_settings(env, LIGHT_SLEEP_IDLE=IDLE)
    if "LINK_LIGHT_SLEEP" in findings.unmapped:
        findings.fail(f"LIGHT_SLEEP_IDLE {IDLE} not checked, because LINK_LIGHT_SLEEP cannot be read")
        findings.finish()
        return
    env.log.info("LIGHT_SLEEP_IDLE %d: quiet, then the scrubber every %d cycles", IDLE, SCRUB_SPREAD)
    monitor = LinkSleepMonitor(env, IDLE)
    touch_banks(env)
    await env.drain(limit=40_000)
    await env.wait_for(lambda: all(monitor.known[bank] for bank in range(banks) if monitor.awake >> bank & 1),
                       20_000, "an access in every awake link bank")
    counting = "CYCLES_LINK_LIGHT_SLEEP" not in findings.unmapped
    clears = await clear_link_counters(env) if counting else None
    compared = 0
    samples = 0
    end = env.cycle() + QUIET_CYCLES
    spread = False
    while True:
        await env.cycles(SAMPLE_STEP)
        wrong, count = await check_status(env, monitor)
        for message in wrong:
            findings.fail(("scrubber reads: " if spread else "quiet: ") + message)
        compared += count
        samples += 1
        if env.cycle() >= end:
            if spread:
                break
            spread = True
            await commit_settings(env, SCRUB_INTERVAL=SCRUB_SPREAD)
            end = env.cycle() + SPREAD_CYCLES
    await commit_settings(env, SCRUB_INTERVAL=0)
    env.log.info("%d status samples, %d bank states compared, %d entries into light sleep per bank %s", samples,
                 compared, sum(monitor.transitions), monitor.transitions)

    # Each counter grew by the cycles the status showed, seen within the counter latency
    counters = await read_counters(env, findings) if counting else None
    for bank, (value, start, end) in enumerate(counters or []):
        if not monitor.sure(bank):
            env.log.info("bank %d: not awake throughout, counter %d not compared", bank, value)
            continue
        clear_start, clear_end = clears[bank]
        least = sum(states >> bank & 1 for cycle, states in monitor.history
                    if clear_end < cycle < start - VISIBLE_CYCLES)
        most = sum(states >> bank & 1 for cycle, states in monitor.history if clear_start <= cycle <= end)
        slack = 2 * (monitor.transitions[bank] + 1)
        env.log.info("bank %d: CYCLES_LINK_LIGHT_SLEEP %d, predicted %d to %d (slack %d), %d accesses", bank, value,
                     least, most, slack, monitor.accesses[bank])
        if not least - slack <= value <= most + slack:
            findings.fail(f"CYCLES_LINK_LIGHT_SLEEP of bank {bank} counts {value}, predicted {least} to {most}")
    monitor.stop()
    findings.finish()


@pytest.mark.parametrize("which", ["small"])
def test_top_link_light_sleep(which):
    run_top(which, __file__, "link_light_sleep")


# The same tests on a build for macros that need two cycles after light sleep before an access
WAKE_2 = {"ISM_LIGHT_SLEEP_WAKE": 2}


@pytest.mark.parametrize("which", ["small"])
def test_top_link_light_sleep_wake_2(which):
    run_top(which, __file__, "link_light_sleep", defines=WAKE_2)
