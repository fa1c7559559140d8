# Line rate through the frame state

import sys
from dataclasses import dataclass
from pathlib import Path

import cocotb
import pytest

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

from model import Verdict, queue_of  # noqa: E402
from model.geometry import cells_of  # noqa: E402
from tb.bench import run_top  # noqa: E402
from tb.env import TopEnv  # noqa: E402
from tb.flush import check_flushed, hold_queues, wait_flush, write_flush  # noqa: E402
from tb.frame_state import FrameStateMonitor  # noqa: E402
from tb.rate import (  # noqa: E402
    LINK_PER_CELL_LIMIT, access_counts, delivered_cells, log_links, rate_target, window_rates)
from tb.scheduler import line_cycles  # noqa: E402

FLUSHED_PORT = 0
FLUSHED_CLASS = 3
FLUSHED_SHARE = 0.5
OTHER_CLASSES = (0, 1, 2, 4, 5)
LARGEST_GROUP = 4


@dataclass
class Traffic:
    length: int
    cut_through: bool
    senders: int
    group: str
    warmup_cycles: int
    measured_cycles: int
    flush_gap: int = 0


# Windows of 12,000 cycles keep each case within about four minutes on the large build, even where the egress
# falls behind and the drain takes as long again
TRAFFIC = {
    "cut_through_65": Traffic(65, True, 12, "own", 1_500, 12_000),
    "multicast_64": Traffic(64, False, 6, "pairs", 1_500, 12_000),
    "multicast_65_cut_through": Traffic(65, True, 6, "pairs", 1_500, 12_000),
    "broadcast_64": Traffic(64, False, 1, "all", 1_500, 12_000),
    "broadcast_65_cut_through": Traffic(65, True, 1, "all", 1_500, 12_000),
    "flush_mix": Traffic(65, True, 6, "mix", 1_500, 12_000, flush_gap=600),
}


class Rounds:
    """Egress groups of each round of frames, one group per sending port, which together name every egress port
    once. Each egress port is therefore offered its line rate while the senders run at theirs."""

    def __init__(self, rng, ports, senders, kind):
        self.rng = rng
        self.ports = ports
        self.senders = senders
        self.kind = kind
        self.groups = {}

    def sizes(self):
        if self.kind == "pairs":
            return [2] * self.senders
        if self.kind == "all":
            return [self.ports]

        # Move single ports between groups, so that unicast, pairs, triples and fours mix
        sizes = [self.ports // self.senders] * self.senders
        for _ in range(self.senders):
            giver, taker = self.rng.sample(range(self.senders), 2)
            if sizes[giver] > 1 and sizes[taker] < LARGEST_GROUP:
                sizes[giver] -= 1
                sizes[taker] += 1
        return sizes

    def group(self, sender, number):
        if self.kind == "own":
            return [(sender + self.ports // 2 + 1) % self.ports]
        if number not in self.groups:
            order = list(range(self.ports))
            self.rng.shuffle(order)
            groups = []
            for size in self.sizes():
                groups.append(sorted(order[:size]))
                order = order[size:]
            self.groups[number] = groups
        return self.groups[number][sender]


async def shared_rate_run(dut, name):
    traffic = TRAFFIC[name]
    cycles_needed = traffic.warmup_cycles + traffic.measured_cycles
    env = TopEnv(dut, watchdog=cycles_needed + 60_000)
    await env.start()
    ports = env.geometry.num_ports
    rng = env.rng
    forwarding = env.forwarding
    scheduler = env.scheduler
    scheduler.enabled = True
    scheduler.pace = True
    senders = list(range(traffic.senders))
    rounds = Rounds(rng, ports, traffic.senders, traffic.group)
    flushing = traffic.flush_gap > 0
    flushed_queue = queue_of(FLUSHED_PORT, FLUSHED_CLASS)
    monitor = FrameStateMonitor(env)

    # Line rate on each sender, every egress port offered its line rate
    length = traffic.length
    copies = ports
    env.log.info("%s: %d-byte %s frames, %d sending ports, %d copies a round: offered %.3f cells per cycle in "
                 "and %.3f out", name, length, "cut-through" if traffic.cut_through else "store-and-forward",
                 traffic.senders, copies, traffic.senders * cells_of(length) / line_cycles(length),
                 copies * cells_of(length) / line_cycles(length))

    def make_frame(port, number):
        group = rounds.group(port, number)
        class_id = number % 6
        if flushing:
            class_id = rng.choice(OTHER_CLASSES)
            if FLUSHED_PORT in group and len(group) > 1 and rng.random() < FLUSHED_SHARE:
                class_id = FLUSHED_CLASS
        port_map = sum(1 << destination for destination in group)
        return forwarding.frame(port, port_map, length, class_id=class_id, cut_through=traffic.cut_through)

    # Held queue for the flushes, which only multicast copies reach, so that no writer is left without a copy
    if flushing:
        hold_queues(env, [flushed_queue])
        env.log.info("queue %d (port %d, class %d) held, a flush every %d cycles in the measured window",
                     flushed_queue, FLUSHED_PORT, FLUSHED_CLASS, traffic.flush_gap)

    # Warm-up and measured window
    start = env.counters()
    lost = await env.line_rate(make_frame, None, ports=senders, until=env.cycle() + traffic.warmup_cycles)
    env.log.info("warm-up done at cycle %d", env.cycle())
    window_start = env.counters()
    monitor.start()
    window_end_cycle = env.cycle() + traffic.measured_cycles
    task = cocotb.start_soon(env.line_rate(make_frame, None, ports=senders, until=window_end_cycle))
    removed_total = 0
    flushes = []
    while flushing and env.cycle() + traffic.flush_gap < window_end_cycle - 400:
        await env.cycles(traffic.flush_gap)
        before = env.counters()
        _, written = await write_flush(env, flushed_queue)
        status = await wait_flush(env, flushed_queue)
        flushes.append((before, env.counters()))
        monitor.flush_removed(written, status["removed"])
        removed_total += status["removed"]
    lost += await task
    window_end = env.counters()
    monitor.stop()
    env.log.info("measured window done at cycle %d, %d flushes removed %d copies", env.cycle(), len(flushes),
                 removed_total)

    # Drain with every queue granted
    if flushing:
        hold_queues(env, [])
    await env.drain(limit=60_000)
    end = env.counters()
    failures = []

    # Rates over the window, which can cut one frame per sender and one copy per egress port at each end
    frames = [frame for frame, _ in monitor.frames if frame.copies]
    delivered = delivered_cells(env)
    copies_delivered = len(env.model.deliveries)

    # Copies of the held queue leave only in the drain, so the read target counts the other copies
    granted = [delivery for delivery in env.model.deliveries
               if not (flushing and delivery.copy.queue == flushed_queue)]
    per_frame = len(granted) / len(frames)
    write_target = rate_target(length, traffic.senders)
    read_target = write_target * per_frame
    cycles, write_rate, read_rate = window_rates(window_start, window_end)

    # Leave out the flushes, in which grants may keep only one cycle in three and a paced port does not make up a
    # late grant
    if flushes:
        inside = [window_rates(before, after) for before, after in flushes]
        inside_cycles = sum(length for length, _, _ in inside)
        inside_writes = sum(length * rate for length, rate, _ in inside)
        inside_reads = sum(length * rate for length, _, rate in inside)
        env.log.info("during the flushes, %d cycles: %.3f data writes and %.3f data reads per cycle", inside_cycles,
                     inside_writes / inside_cycles, inside_reads / inside_cycles)
        write_rate = (write_rate * cycles - inside_writes) / (cycles - inside_cycles)
        read_rate = (read_rate * cycles - inside_reads) / (cycles - inside_cycles)
        cycles -= inside_cycles
    write_tolerance = traffic.senders * cells_of(length) / cycles
    read_tolerance = copies * cells_of(length) / cycles
    env.log.info("measured over %d cycles: %.3f data writes per cycle (target %.3f, window tolerance %.3f), %.3f "
                 "data reads per cycle (target %.3f for %.2f copies delivered a frame, window tolerance %.3f)",
                 cycles, write_rate, write_target, write_tolerance, read_rate, read_target, per_frame,
                 read_tolerance)
    if write_rate < write_target - write_tolerance:
        failures.append(f"cell rate in {write_rate:.3f}, target {write_target:.3f}")
    if read_rate < read_target - read_tolerance:
        failures.append(f"cell rate out {read_rate:.3f}, target {read_target:.3f}")

    # Accesses per cell over the whole run
    stored = sum(cells_of(len(frame.data)) for frame in frames)
    stopped = [frame for frame in frames if frame.writer_stopped]
    writes, reads, links, budget = access_counts(env, start, end)
    cells = sum(delivered)
    env.log.info("%d frames stored in %d cells, %d copies delivered in %d cells", len(frames), stored,
                 copies_delivered, cells)
    env.log.info("data writes %d for %d stored cells, data reads per port %s for cells sent %s", writes, stored,
                 reads, delivered)
    log_links(env, links, budget, cells)
    if lost:
        failures.append(f"{lost} frames lost to MAC FIFO overflow")
    if stopped:
        failures.append(f"{len(stopped)} writers stopped with no copy left, first frame {stopped[0].number}")
    if writes != stored:
        failures.append(f"{writes} data writes for {stored} stored cells")
    if reads != delivered:
        failures.append(f"data reads per port {reads}, cells sent {delivered}")
    if budget > LINK_PER_CELL_LIMIT * cells:
        failures.append(f"{budget / cells:.3f} link accesses per delivered cell")

    # Every copy admitted for sure, so that each one not flushed must leave
    refused = env.model.stats.get("copies_refused", 0)
    open_copies = [copy for frame in frames for copy in frame.copies if copy.verdict is not Verdict.ADMIT]
    env.log.info("model: %s", env.model.stats)
    if refused or open_copies:
        failures.append(f"{refused} copies refused by admission and {len(open_copies)} with an open decision")
    if flushing:
        if not flushes:
            failures.append("no flush ran in the measured window")
        await check_flushed(env, {flushed_queue: removed_total})

    failures += monitor.report(traffic.senders / line_cycles(length))
    assert not failures, "; ".join(failures)


@cocotb.test()
async def cut_through_65(dut):
    await shared_rate_run(dut, "cut_through_65")


@cocotb.test()
async def multicast_64(dut):
    await shared_rate_run(dut, "multicast_64")


@cocotb.test()
async def multicast_65_cut_through(dut):
    await shared_rate_run(dut, "multicast_65_cut_through")


@cocotb.test()
async def broadcast_64(dut):
    await shared_rate_run(dut, "broadcast_64")


@cocotb.test()
async def broadcast_65_cut_through(dut):
    await shared_rate_run(dut, "broadcast_65_cut_through")


@cocotb.test()
async def flush_mix(dut):
    await shared_rate_run(dut, "flush_mix")


@pytest.mark.parametrize("name", TRAFFIC)
def test_top_line_rate_shared(name):
    run_top("large", __file__, name)
