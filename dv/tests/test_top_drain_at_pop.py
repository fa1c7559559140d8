# Bank drain chosen in the cycle of an allocation from that bank, under cut-through writers

import sys
from pathlib import Path

import cocotb
import pytest

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

from model.geometry import CELL_BYTES  # noqa: E402
from tb.bench import run_top  # noqa: E402
from tb.errors import ErrorsEnv  # noqa: E402
from tb.power import BankMonitor, commit_power, reset_settings  # noqa: E402

# Every port writing cut-through frames back to back makes writes wait for bank slots, which wakes a third bank, and
# a short quiet dwell drains it again while frames still write into it
WAKE_LATENCY = 8
WAKE_MARK = 34
DRAIN_MARK = 35
DWELL = 32
PRESSURE_LIMIT = 4
PRESSURE_WINDOW = 32

STEP_CYCLES = 2_000
CYCLES_LIMIT = 60_000
POP_DRAINS_WANTED = 4
FRAME_CELLS = (2, 12)


class FullRate:
    """Keeps two cut-through frames waiting at every ingress port, to other ports."""

    def __init__(self, env):
        self.env = env
        self.running = True
        self.sent = 0
        cocotb.start_soon(self._run())

    async def _run(self):
        env = self.env
        ports = env.geometry.num_ports
        while self.running:
            for port in range(ports):
                if env.sources[port].count() < 2:
                    self.sent += 1
                    dest = (port + 1 + self.sent % (ports - 1)) % ports
                    length = env.rng.randint(*FRAME_CELLS) * CELL_BYTES - env.rng.randrange(CELL_BYTES)
                    env.send(env.forwarding.frame(port, 1 << dest, length, class_id=self.sent % 6,
                                                  cut_through=True))
            await env.cycles(8)


class DrainWatch:
    """Drain starts of each bank, and those whose bank gave a page in the cycle the drain was chosen."""

    def __init__(self, env, monitor):
        self.env = env
        self.monitor = monitor
        self.starts = []
        self.at_pop = []
        self.same_edge = []
        self.running = True
        cocotb.start_soon(self._run())

    async def _run(self):
        env = self.env
        top = env.top
        last_draining = None
        last_alloc = None
        while self.running:
            await env.edge
            if not env.ports_open(env.cycle()):
                last_draining = None
                continue
            cycle = env.cycle()
            draining = int(top.bank_draining.value)
            alloc = int(top.alloc_bank.value) if int(top.alloc_valid.value) else None
            if last_draining is not None:
                for bank in range(env.geometry.num_banks):
                    if draining >> bank & 1 and not last_draining >> bank & 1:
                        self.starts.append((cycle, bank))
                        if last_alloc == bank:
                            self.at_pop.append((cycle, bank))
                        if alloc == bank:
                            self.same_edge.append((cycle, bank))
            last_draining = draining
            last_alloc = alloc


@cocotb.test()
async def drain_at_pop(dut):
    env = ErrorsEnv(dut, watchdog=600_000)
    monitor = BankMonitor(env)
    await env.start()
    await monitor.started()
    env.scheduler.enabled = True
    settings = reset_settings(env.geometry).with_(wake_latency=WAKE_LATENCY, wake_mark=WAKE_MARK,
                                                  drain_mark=DRAIN_MARK, dwell=DWELL, pressure_limit=PRESSURE_LIMIT,
                                                  pressure_window=PRESSURE_WINDOW)
    await commit_power(env, monitor, settings)
    watch = DrainWatch(env, monitor)

    # Run full-rate cut-through traffic
    traffic = FullRate(env)
    start = env.cycle()
    while len(watch.at_pop) < POP_DRAINS_WANTED and env.cycle() - start < CYCLES_LIMIT:
        await env.cycles(STEP_CYCLES)
        env.log.info("cycle %d: %d drain starts, %d of them chosen in the cycle of a pop from the bank, %d with a "
                     "pop at the same edge, %d wakes, %d shutdowns, %d frames", env.cycle(), len(watch.starts),
                     len(watch.at_pop), len(watch.same_edge), len(monitor.wakes), len(monitor.shutdowns),
                     traffic.sent)
    traffic.running = False

    await env.drain(limit=60_000)
    watch.running = False
    stats = env.model.stats
    env.log.info("drains at a pop %s, drain starts by bank %s, lowest awake count %d, %d cut-through frames, "
                 "%d copies sent", watch.at_pop[:12],
                 {bank: sum(1 for _, b in watch.starts if b == bank) for bank in range(env.geometry.num_banks)},
                 monitor.lowest_awake, stats.get("cut_through_frames", 0), stats.get("delivered", 0))
    await env.check_pages("after the drains", 0)
    if stats.get("delivered_aborted", 0):
        env.fail(f"{stats['delivered_aborted']} copies ended with abort")
    if len(watch.at_pop) < POP_DRAINS_WANTED:
        env.fail(f"only {len(watch.at_pop)} of {len(watch.starts)} drain starts came in the cycle of a pop from "
                 f"their bank, {POP_DRAINS_WANTED} wanted")
    env.finish()


@pytest.mark.parametrize("which", ["small"])
def test_top_drain_at_pop(which):
    run_top(which, __file__, "drain_at_pop")
