# Statistics unit tests

import os
import random
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import Event, FallingEdge, Timer

from stats_model import (AWAKE, BANK_WORDS, LINK_WORDS, DRAINING, OFF, PEAK_WORD, QUEUE_WORDS, REASONS, VISIBLE_CYCLES,
                         WAKING, StatsModel)

CLOCK_NS = 10
REASON_W = 3
DEPTH_W = 16
STATE_W = 2
COUNTER_MASK = (1 << 48) - 1
QUIET_CYCLES = VISIBLE_CYCLES + 16

# A request must be answered within this many cycles, or the watchdog fails the test
REQUEST_TIMEOUT = 16


def pack(values, width):
    word = 0
    for item, value in enumerate(values):
        word |= (value & ((1 << width) - 1)) << (item * width)
    return word


class Request:

    def __init__(self, key, clear):
        self.key = key
        self.clear = clear
        self.start = None
        self.taken = None
        self.value = None
        self.done = Event()


class Bench:
    """Drives the statistics unit as admission, the queue unit, the power manager and the register file would."""

    def __init__(self, dut, max_cycles=400_000):
        self.dut = dut
        self.rng = random.Random(int(os.environ.get("STATS_SEED", "1")))
        self.ports = len(dut.i_request_port_map)
        self.queues = len(dut.i_queue_depth) // DEPTH_W
        self.classes = self.queues // self.ports
        self.banks = len(dut.i_bank_light_sleep)
        self.model = StatsModel(self.ports, self.classes, self.banks)
        self.max_cycles = max_cycles
        self.cycle = 0
        self.in_reset = True
        self.request = None
        self.requested = None
        self.pending = deque()
        self.failures = []
        self.reads = 0
        self.exact_reads = 0

        # Traffic knobs
        self.cell_rate = 0.0
        self.broadcast_rate = 0.2
        self.refuse_rate = 0.3
        self.last_rate = 0.3
        self.pool_rate = 0.05
        self.flush_rate = 0.05
        self.depth_rate = 0.3
        self.bank_rate = 0.01
        self.light_rate = 0.02
        self.traffic = None
        self.paused = False

        self.depth = [0] * self.queues
        self.bank_state = [AWAKE] * self.banks
        self.bank_light = [0] * self.banks
        self.link_light = [0] * self.banks

    def log(self, message):
        self.dut._log.info(f"cycle {self.cycle}: {message}")

    async def start(self):
        dut = self.dut
        dut.i_clk.value = 0
        dut.i_rst_n.value = 0
        self.drive_idle()
        dut.i_counter_valid.value = 0
        dut.i_counter_addr.value = 0
        dut.i_counter_clear.value = 0
        await Timer(1, unit="ns")
        cocotb.start_soon(Clock(dut.i_clk, CLOCK_NS, unit="ns").start())
        cocotb.start_soon(self.run())
        await self.reset(4)

    def drive_idle(self):
        dut = self.dut
        dut.i_request_discard.value = 0
        dut.i_request_port_map.value = 0
        dut.i_request_class.value = 0
        dut.i_request_last.value = 0
        dut.i_decision_valid.value = 0
        dut.i_cell_copies.value = 0
        dut.i_cell_refused.value = 0
        dut.i_cell_refused_reason.value = 0
        dut.i_copy_pool_drop_valid.value = 0
        dut.i_copy_pool_drop_queue.value = 0
        dut.i_flush_valid.value = 0
        dut.i_flush_queue.value = 0

    async def reset(self, cycles):
        """Core reset: the register file abandons its request, and accounts return to zero."""
        self.in_reset = True
        await FallingEdge(self.dut.i_clk)
        self.dut.i_rst_n.value = 0
        self.depth = [0] * self.queues
        self.dut.i_queue_depth.value = 0
        for _ in range(cycles):
            await FallingEdge(self.dut.i_clk)
        if self.request is not None:
            self.log(f"reset abandoned the request for {self.request.key}")
            self.request.done.set()
            self.request = None
        self.dut.i_counter_valid.value = 0
        self.dut.i_rst_n.value = 1
        self.model.reset(self.cycle)
        self.in_reset = False
        self.log(f"reset released after {cycles} cycles")

    async def run(self):
        """Per-cycle driver: inputs change after each falling edge and are sampled at the next rising edge."""
        dut = self.dut
        while True:
            await FallingEdge(dut.i_clk)
            self.cycle += 1
            assert self.cycle < self.max_cycles, "watchdog: cycle limit reached"
            self.service_request()
            if self.in_reset:
                self.drive_idle()
                self.requested = None
                continue
            self.drive_cycle()

    # Register file stand-in

    def service_request(self):
        dut = self.dut
        request = self.request
        if request is not None and request.taken is not None:
            self.request = None
            dut.i_counter_valid.value = 0
            self.finish(request)
        if self.request is None and self.pending and not self.in_reset:
            request = self.pending.popleft()
            request.start = self.cycle
            dut.i_counter_valid.value = 1
            dut.i_counter_addr.value = StatsModel.address(request.key)
            dut.i_counter_clear.value = int(request.clear)
            self.request = request
        request = self.request
        if request is None:
            return
        if int(dut.o_counter_ready.value) == 1:
            request.taken = self.cycle
            request.value = int(dut.o_counter_data.value)
        elif self.cycle - request.start > REQUEST_TIMEOUT:
            self.fail(f"watchdog: request for {request.key} not taken in {REQUEST_TIMEOUT} cycles")

    def finish(self, request):
        problem = self.model.check(request.key, request.value, request.start, request.taken)
        self.reads += 1
        if problem is not None:
            self.fail(f"{self.describe(request.key)} read from cycle {request.start} to {request.taken}: {problem}")
        if request.clear:
            self.model.clear(request.key, request.start, request.taken)
        request.done.set()

    def fail(self, message):
        self.log("error: " + message)
        self.failures.append(message)
        assert len(self.failures) < 20, "too many errors, stopping"

    @staticmethod
    def describe(key):
        kind, index, word = key
        if kind == "bank":
            return f"bank {index} {BANK_WORDS[word]}"
        if kind == "link":
            return f"link bank {index} {LINK_WORDS[word]}"
        return f"queue {index} {QUEUE_WORDS[word]}"

    def submit(self, key, clear=False):
        request = Request(key, clear)
        self.pending.append(request)
        return request

    async def access(self, key, clear=False):
        request = self.submit(key, clear)
        await request.done.wait()
        return request

    async def sweep(self, label, clear=False):
        """Read, or clear, every counter of the build."""
        self.log(f"{label}: {'clearing' if clear else 'reading'} all {len(self.model.keys())} counters")
        before = len(self.failures)
        requests = [self.submit(key, clear) for key in self.model.keys()]
        for request in requests:
            await request.done.wait()
        exact = sum(1 for r in requests if self.is_exact(r))
        self.log(f"{label}: {len(requests)} counters checked, {exact} exactly, "
                 f"{len(self.failures) - before} errors")

    def is_exact(self, request):
        counter = self.model.counter(request.key)
        if request.key[2] == PEAK_WORD and request.key[0] == "queue":
            low = counter.highest(counter.clear_window[1] + 1, request.start - 1)
            return low == counter.highest(counter.clear_window[0], request.taken)
        low = max(0, counter.total(request.start - VISIBLE_CYCLES) - counter.total(counter.clear_window[1]))
        return low == counter.total(request.taken) - counter.total(counter.clear_window[0] - VISIBLE_CYCLES)

    def random_key(self):
        keys = self.model
        if self.rng.random() < 0.1:
            return ("link", self.rng.randrange(keys.banks), 0)
        if self.rng.random() < 0.2:
            return ("bank", self.rng.randrange(keys.banks), self.rng.randrange(len(BANK_WORDS)))
        return ("queue", self.rng.randrange(keys.queues), self.rng.randrange(len(QUEUE_WORDS)))

    # Traffic

    def random_cell(self):
        rng = self.rng
        full = (1 << self.ports) - 1
        if rng.random() < self.broadcast_rate:
            port_map = full
        else:
            port_map = rng.randrange(1, full + 1)
        class_id = rng.randrange(self.classes)
        last = rng.random() < self.last_rate
        mode = rng.random()
        copies = refused = 0
        reasons = [0] * self.ports
        if mode < 0.1:
            # Every copy refused at this cell, for one reason
            refused = port_map
            reasons = [rng.randrange(len(REASONS))] * self.ports
        elif mode < 0.2:
            copies = port_map
        else:
            for port in range(self.ports):
                if not (port_map >> port) & 1:
                    continue
                pick = rng.random()
                if pick < self.refuse_rate:
                    refused |= 1 << port
                    reasons[port] = rng.randrange(len(REASONS))
                elif pick < self.refuse_rate + 0.15:
                    pass  # refused at an earlier cell
                else:
                    copies |= 1 << port
        return dict(port_map=port_map, class_id=class_id, last=last, copies=copies, refused=refused,
                    reasons=reasons)

    def random_cycle(self):
        rng = self.rng
        inputs = {}
        if rng.random() < self.cell_rate:
            inputs["cell"] = self.random_cell()
        if rng.random() < self.pool_rate:
            inputs["pool"] = rng.randrange(self.queues)
        if rng.random() < self.flush_rate:
            inputs["flush"] = rng.randrange(self.queues)
        return inputs

    def move_depths(self):
        rng = self.rng
        changed = False
        for _ in range(3):
            if rng.random() < self.depth_rate:
                queue = rng.randrange(self.queues)
                step = rng.choice((-40, -3, -1, 1, 1, 2, 5, 60))
                self.depth[queue] = min(max(self.depth[queue] + step, 0), (1 << DEPTH_W) - 1)
                changed = True
        return changed

    def move_banks(self):
        rng = self.rng
        for bank in range(self.banks):
            if rng.random() < self.bank_rate:
                following = {OFF: WAKING, WAKING: AWAKE, AWAKE: DRAINING, DRAINING: OFF}
                self.bank_state[bank] = following[self.bank_state[bank]] if rng.random() < 0.7 \
                    else rng.randrange(4)
            if rng.random() < self.light_rate:
                self.bank_light[bank] ^= 1
            if rng.random() < self.light_rate:
                self.link_light[bank] ^= 1

    def drive_cycle(self):
        dut = self.dut
        if self.paused:
            inputs = {"depths": False, "banks": True}
        elif self.traffic is not None:
            inputs = self.traffic(self)
        else:
            inputs = self.random_cycle()
        # Present a cell's request one cycle ahead of its decision, as admission does
        cell = self.requested
        self.requested = inputs.get("cell")
        if self.requested is not None:
            dut.i_request_port_map.value = self.requested["port_map"]
            dut.i_request_class.value = self.requested["class_id"]
            dut.i_request_last.value = int(self.requested["last"])
        if cell is not None:
            dut.i_decision_valid.value = 1
            dut.i_cell_copies.value = cell["copies"]
            dut.i_cell_refused.value = cell["refused"]
            dut.i_cell_refused_reason.value = pack(cell["reasons"], REASON_W)
            self.model.cell(self.cycle, cell["port_map"], cell["class_id"], cell["last"], cell["copies"],
                            cell["refused"], cell["reasons"])
        else:
            dut.i_decision_valid.value = 0
        if "pool" in inputs:
            dut.i_copy_pool_drop_valid.value = 1
            dut.i_copy_pool_drop_queue.value = inputs["pool"]
            self.model.copy_pool_drop(self.cycle, inputs["pool"])
        else:
            dut.i_copy_pool_drop_valid.value = 0
        if "flush" in inputs:
            dut.i_flush_valid.value = 1
            dut.i_flush_queue.value = inputs["flush"]
            self.model.flush(self.cycle, inputs["flush"])
        else:
            dut.i_flush_valid.value = 0
        changed = inputs["depths"] if "depths" in inputs else self.move_depths()
        if changed:
            dut.i_queue_depth.value = pack(self.depth, DEPTH_W)
        self.model.depths(self.cycle, self.depth)
        if "banks" not in inputs:
            self.move_banks()
        dut.i_bank_state.value = pack(self.bank_state, STATE_W)
        dut.i_bank_light_sleep.value = pack(self.bank_light, 1)
        dut.i_link_light_sleep.value = pack(self.link_light, 1)
        self.model.bank_cycle(self.cycle, self.bank_state, self.bank_light)
        self.model.link_cycle(self.cycle, self.link_light)

    async def cycles(self, count):
        for _ in range(count):
            await FallingEdge(self.dut.i_clk)

    async def quiet(self, count=QUIET_CYCLES):
        """Stop traffic, keeping depths and bank states, and wait out the visibility bound."""
        self.paused = True
        await self.cycles(count)

    def resume(self):
        self.paused = False

    async def racing_reads(self, count, clear_rate=0.0, back_to_back=False):
        """Keep reads, and some clears, of random counters going while traffic runs."""
        end = self.cycle + count
        while self.cycle < end:
            if not self.pending:
                self.submit(self.random_key(), clear=self.rng.random() < clear_rate)
            if back_to_back and len(self.pending) < 2:
                self.submit(self.random_key())
            await FallingEdge(self.dut.i_clk)

    def finish_test(self):
        self.log(f"{self.reads} counter requests checked")
        assert not self.failures, f"{len(self.failures)} errors, first: {self.failures[0]}"


async def new_bench(dut):
    bench = Bench(dut)
    await bench.start()
    return bench


@cocotb.test()
async def random_traffic(dut):
    """Random decisions, drops, depths and bank states with reads racing them, then every counter read."""
    bench = await new_bench(dut)
    cycles = int(os.environ.get("STATS_CYCLES", "6000"))
    bench.cell_rate = 0.9
    bench.log(f"random traffic for {cycles} cycles with racing reads")
    await bench.racing_reads(cycles)
    await bench.quiet()
    await bench.sweep("after traffic")
    bench.resume()
    bench.cell_rate = 0.5
    bench.broadcast_rate = 0.6
    bench.log(f"broadcast-heavy traffic for {cycles // 2} cycles with back-to-back reads")
    await bench.racing_reads(cycles // 2, back_to_back=True)
    await bench.quiet()
    await bench.sweep("after broadcast traffic")
    bench.finish_test()


@cocotb.test()
async def clears_racing(dut):
    """Clears and reads of random counters while traffic runs, then every counter read and cleared."""
    bench = await new_bench(dut)
    cycles = int(os.environ.get("STATS_CYCLES", "6000"))
    bench.cell_rate = 0.9
    bench.log(f"traffic for {cycles} cycles with reads and clears racing it")
    await bench.racing_reads(cycles, clear_rate=0.3)
    bench.log("clear a counter right after its events, and read it again at once")
    for _ in range(60):
        key = bench.random_key()
        await bench.access(key)
        await bench.access(key, clear=True)
        await bench.access(key)
    await bench.quiet()
    await bench.sweep("after racing clears")
    await bench.sweep("clear", clear=True)
    await bench.sweep("after clearing")
    bench.finish_test()


def burst_phases(bench):
    """Saturating phases: every class in turn with every copy admitted, then refused for each reason.

    The copy-pool and flush inputs hit one queue of the class in each phase, so together with
    refusals of that reason the queue's copy-pool and flush deltas take two events a cycle.
    """
    full = (1 << bench.ports) - 1
    phases = []
    for class_id in range(bench.classes):
        for outcome in ["admit"] + list(range(len(REASONS))):
            target = (class_id * 7 + len(phases)) % bench.ports * bench.classes + class_id
            if outcome == "admit":
                cell = dict(port_map=full, class_id=class_id, last=True, copies=full, refused=0,
                            reasons=[0] * bench.ports)
            else:
                cell = dict(port_map=full, class_id=class_id, last=True, copies=0, refused=full,
                            reasons=[outcome] * bench.ports)
            phases.append((cell, target))
    return phases


def bank_burst_states(bench, phase):
    """Hold each bank in one residency word for a phase, rotating the words over the phases."""
    states = []
    for bank in range(bench.banks):
        word = (phase + bank) % len(BANK_WORDS)
        states.append([(AWAKE, 0), (AWAKE, 1), (OFF, 0), (WAKING, 0)][word])
    return states


def drain_gap(entries):
    """Longest time between two drains of one delta, with a software request every 4 cycles."""
    return entries + -(-entries // 3)


async def watch_deltas(bench, highest):
    """Keep the largest delta seen at each drain pointer, which is the value drained there."""
    dut = bench.dut
    sources = {"single": dut.u_single_deltas, "double": dut.u_double_deltas, "bank": dut.u_bank_deltas}
    while True:
        await FallingEdge(dut.i_clk)
        for name, deltas in sources.items():
            word = int(deltas.o_delta.value)
            width = int(deltas.DELTA_W.value)
            while word:
                highest[name] = max(highest[name], word & ((1 << width) - 1))
                word >>= width


@cocotb.test()
async def delta_burst(dut):
    """Fill every delta to its bound with back-to-back reads holding off the drain, then read all."""
    bench = await new_bench(dut)
    queue_gap = drain_gap(bench.queues)
    bank_gap = drain_gap(bench.banks * len(BANK_WORDS))
    length = 2 * queue_gap + 8
    highest = {"single": 0, "double": 0, "bank": 0}
    cocotb.start_soon(watch_deltas(bench, highest))
    phases = burst_phases(bench)
    bench.log(f"{len(phases)} saturating phases of {length} cycles with reads at the highest rate")
    for number, (cell, target) in enumerate(phases):
        states = bank_burst_states(bench, number)
        bench.bank_state = [s for s, _ in states]
        bench.bank_light = [light for _, light in states]

        def traffic(bench, cell=cell, target=target):
            return {"cell": cell, "pool": target, "flush": target, "banks": True}

        bench.traffic = traffic
        await bench.racing_reads(length, back_to_back=True)
    bench.log("every queue in turn with two copy-pool and two flush events a cycle")
    for queue in range(bench.queues):
        port, class_id = divmod(queue, bench.classes)
        for reason in (REASONS.index("COPY_POOL"), REASONS.index("FLUSH")):
            cell = dict(port_map=1 << port, class_id=class_id, last=True, copies=0, refused=1 << port,
                        reasons=[reason] * bench.ports)

            def traffic(bench, cell=cell, queue=queue):
                return {"cell": cell, "pool": queue, "flush": queue, "banks": True}

            bench.traffic = traffic
            await bench.racing_reads(length, back_to_back=True)
    bench.traffic = None
    await bench.quiet()
    await bench.sweep("after bursts")
    bench.log(f"largest deltas drained: {highest}, bounds {queue_gap} a queue word, "
              f"{2 * queue_gap} for copy-pool and flush, {bank_gap} a bank word")
    assert highest == {"single": queue_gap, "double": 2 * queue_gap, "bank": bank_gap}, \
        "the bursts did not fill the deltas to their bounds"
    bench.finish_test()


@cocotb.test()
async def reset_mid_traffic(dut):
    """Core resets under traffic and during requests; counters restart from zero."""
    bench = await new_bench(dut)
    cycles = int(os.environ.get("STATS_CYCLES", "6000"))
    bench.cell_rate = 0.9
    for round_number in range(3):
        await bench.racing_reads(cycles // 3, clear_rate=0.1)
        while bench.request is None:
            bench.submit(bench.random_key())
            await FallingEdge(dut.i_clk)
        await bench.cycles(bench.rng.randrange(4))
        bench.pending.clear()
        bench.log(f"core reset {round_number + 1} with a request in flight")
        await bench.reset(bench.rng.randrange(1, 6))
        bench.log("reads racing traffic while the counters are first written")
        await bench.racing_reads(300, back_to_back=True)
    await bench.quiet()
    await bench.sweep("after resets")
    bench.finish_test()


async def load_counter(bench, ram, pointer, entry, key, value):
    """Write a counter word through the memory's back door, at a cycle when no operation on it is in flight.

    Events not yet drained stay in their delta, so the model moves by the difference between the
    new word and the word the memory held.
    """
    while True:
        busy = int(pointer.value) == entry
        for stage in ("read", "load", "update"):
            if int(getattr(ram, f"{stage}_valid_r").value) and int(getattr(ram, f"{stage}_addr_r").value) == entry:
                busy = True
        if not busy:
            break
        await FallingEdge(bench.dut.i_clk)
    memory = ram.u_memory.mem[entry]
    old = int(memory.value)
    memory.value = value
    bench.model.counter(key).add(bench.cycle, value - old)


@cocotb.test()
async def wide_values(dut):
    """Counters loaded near a 32-bit carry count across it while reads race them."""
    bench = await new_bench(dut)
    await bench.quiet()
    bench.log("load counters just below a carry into the high word")
    loaded = 0
    for queue in range(bench.queues):
        for word in range(PEAK_WORD):
            value = (1 << 32) - bench.rng.randrange(1, 40) + (bench.rng.randrange(1 << 16) << 32)
            await load_counter(bench, dut.g_queue_memory[word].u_counter_ram, dut.queue_pointer_r, queue,
                               ("queue", queue, word), value & COUNTER_MASK)
            loaded += 1
    for bank in range(bench.banks):
        for word in range(len(BANK_WORDS)):
            value = (bench.rng.randrange(1, 1 << 16) << 32) | 0xFFFFFE00
            await load_counter(bench, dut.u_bank_ram, dut.bank_pointer_r, bank * len(BANK_WORDS) + word,
                               ("bank", bank, word), value)
            loaded += 1
    bench.log(f"{loaded} counters loaded")
    keys = [key for key in bench.model.keys() if key[0] == "bank" or key[2] != PEAK_WORD]
    high_words = {key: bench.model.counter(key).totals[-1] >> 32 for key in keys}
    await bench.sweep("loaded values")
    bench.resume()
    bench.cell_rate = 1.0
    bench.broadcast_rate = 0.5
    bench.bank_rate = 0.05
    cycles = int(os.environ.get("STATS_CYCLES", "6000"))
    bench.log(f"traffic for {cycles} cycles across the carries with reads racing it")
    await bench.racing_reads(cycles, back_to_back=True)
    await bench.quiet()
    await bench.sweep("after the carries")
    crossed = sum(1 for key in keys if bench.model.counter(key).totals[-1] >> 32 != high_words[key])
    bench.log(f"{crossed} of {len(keys)} loaded counters carried into the high word")
    assert crossed * 2 >= len(keys), "too few counters carried for the test to mean much"
    bench.finish_test()
