# Directed tests of the protocol-model counterexamples at the top level

import sys
from pathlib import Path

import cocotb

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

from model.geometry import CELL_BYTES, LEN_W, MAX_FRAME_LEN, NUM_CLASSES, STREAM_W, cells_of, queue_of  # noqa: E402
from tb.env import TopEnv  # noqa: E402
from tb.traffic import TrafficLoop  # noqa: E402

# Width of a copy's ingress-charged cell count in frame_t
CELL_COUNT_W = cells_of(MAX_FRAME_LEN).bit_length()

# Pairs each CE-1 port sends per round, kept under the 256 frames after which stream IDs repeat
PAIRS = 40
ROUNDS = 4


def frame_fields(geometry, word):
    """Unpack the fields of a frame_t word that the checks need, from its least significant end."""
    ports = geometry.num_ports
    port_w = (ports - 1).bit_length()
    word >>= ports * CELL_COUNT_W + 1
    cut_through = bool(word & 1)
    word >>= 1 + ports
    src = word & ((1 << port_w) - 1)
    word >>= port_w + 2 + (NUM_CLASSES - 1).bit_length()
    stream = word & ((1 << STREAM_W) - 1)
    length = word >> STREAM_W & ((1 << LEN_W) - 1)
    return src, stream, cut_through, length


class Loader(TrafficLoop):
    """Keeps the other ingress ports busy with long store-and-forward frames, so link writes queue up."""

    def __init__(self, env, sources, destinations):
        super().__init__(env)
        self.sources = list(sources)
        self.destinations = list(destinations)

    async def _run(self):
        env = self.env
        rng = env.rng
        while self.running:
            for port in self.sources:
                if env.sources[port].count() < 3:
                    # Multicast now and then, so walker reads load the link banks too
                    dests = rng.sample(self.destinations, rng.choice([1, 2, 3]))
                    spec = env.forwarding.frame(port, sum(1 << d for d in dests), rng.randint(256, 1500),
                                                class_id=rng.randrange(NUM_CLASSES))
                    env.send(spec)
                    self.sent += 1
            await env.cycles(4)


class HandoverMonitor:
    """Records when each frame reaches the hold stage of the write pipeline and when it is handed to the queues."""

    def __init__(self, env):
        self.env = env
        self.top = env.top
        self.pipe = env.top.u_write_pipe
        self.held = {}
        self.handed = {}
        self.unsafe = set()
        self.order = {}

    def clear(self):
        self.held.clear()
        self.handed.clear()
        self.unsafe.clear()
        self.order.clear()

    async def run(self):
        env = self.env
        geometry = env.geometry
        while True:
            await env.edge
            if not env.core_running():
                continue
            cycle = env.cycle()

            # Frames entering the hold stage, and whether they must wait for chain writes
            if self.pipe.end_valid.value.is_resolvable and int(self.pipe.end_valid.value):
                src, stream, cut_through, _ = frame_fields(geometry, int(self.pipe.end_frame.value))
                self.held.setdefault((src, stream), cycle)
                if not cut_through and not int(self.pipe.u_hold.hold_insert_safe.value):
                    self.unsafe.add((src, stream))

            # Frames handed to the enqueue FIFO, in order per ingress port
            if int(self.top.enqueue_valid.value) and int(self.top.enqueue_ready.value):
                src, stream, _, _ = frame_fields(geometry, int(self.top.enqueue_frame.value))
                if (src, stream) not in self.handed:
                    self.handed[(src, stream)] = cycle
                    self.order.setdefault(src, []).append(stream)


@cocotb.test()
async def cut_through_behind_store_and_forward(dut):
    """CE-1: a 2-cell cut-through frame sent right after a 2-cell store-and-forward frame stays behind it."""
    env = TopEnv(dut, watchdog=400_000)
    await env.start()
    geometry = env.geometry
    ports = geometry.num_ports
    rng = env.rng
    forwarding = env.forwarding
    env.scheduler.enabled = True
    handover = HandoverMonitor(env)
    cocotb.start_soon(handover.run())

    # Record every delivery per queue in egress order
    delivered = {}
    env.tx_listeners.append(lambda d: delivered.setdefault(d.copy.queue, []).append(
        (d.copy.frame.user.stream, len(d.copy.expected or b""), d.copy.abort)))

    total_pairs = 0
    total_waits = 0
    total_overtakes = 0
    for round_number in range(ROUNDS):
        # Two CE-1 ports, each to its own egress port and class, the others loading the write pipeline
        pair_ports = [round_number % ports, (round_number + 3) % ports]
        targets = {src: (src + 1 + round_number % 2) % ports for src in pair_ports}
        classes = {src: rng.randrange(NUM_CLASSES) for src in pair_ports}
        loaders = [port for port in range(ports) if port not in pair_ports]
        loader_targets = [port for port in range(ports) if port not in targets.values()]
        env.log.info("round %d: pairs from ports %s to %s, classes %s, loaders %s to %s", round_number, pair_ports,
                     targets, classes, loaders, loader_targets)
        delivered.clear()
        handover.clear()

        # Start the load first, so the chain writes of the pairs meet a busy link bank
        loader = Loader(env, loaders, loader_targets)
        loader.start()
        await env.cycles(400)

        # Send each pair back to back: A store-and-forward, then B cut-through, both 2 cells, to one queue
        pairs = {src: [] for src in pair_ports}
        for _ in range(PAIRS):
            for src in pair_ports:
                low = 2 * CELL_BYTES - 63
                a = forwarding.unicast(src, targets[src], rng.randint(low, 2 * CELL_BYTES), class_id=classes[src])
                b = forwarding.unicast(src, targets[src], rng.randint(low, 2 * CELL_BYTES), class_id=classes[src],
                                       cut_through=True)
                env.send(a)
                env.send(b)
                pairs[src].append((a, b))
        await env.wait_for(lambda: all(env.sources[src].idle() for src in pair_ports), 60_000, "pairs sent")
        loader.stop()
        await env.drain(limit=80_000)

        # Check every A and B delivered whole, and A ahead of B on their queue
        waits = 0
        overtakes = 0
        for src in pair_ports:
            queue = queue_of(targets[src], classes[src])
            order = [stream for stream, _, _ in delivered.get(queue, [])]
            aborted = {stream for stream, _, abort in delivered.get(queue, []) if abort}
            for number, (a, b) in enumerate(pairs[src]):
                for spec, name in ((a, "A"), (b, "B")):
                    if order.count(spec.stream) != 1 or spec.stream in aborted:
                        env.fail(f"round {round_number} port {src} pair {number}: frame {name} stream "
                                 f"0x{spec.stream:03x} delivered {order.count(spec.stream)} times "
                                 f"(aborted {spec.stream in aborted}) on queue {queue}")
                if order.index(a.stream) > order.index(b.stream):
                    env.fail(f"round {round_number} port {src} pair {number}: cut-through B 0x{b.stream:03x} "
                             f"({len(b.data)} bytes) left queue {queue} before store-and-forward A "
                             f"0x{a.stream:03x} ({len(a.data)} bytes)")

                # Pairs where A waited for its chain writes and B reached the hold stage before A was handed on
                a_key = (src, a.stream)
                b_key = (src, b.stream)
                if a_key in handover.unsafe:
                    waits += 1
                    if b_key in handover.held and handover.held[b_key] < handover.handed.get(a_key, 0):
                        overtakes += 1

            # Check the handover order of the port against the send order
            sent = [spec.stream for pair in pairs[src] for spec in pair]
            handed = [stream for stream in handover.order.get(src, []) if stream in set(sent)]
            if handed != sent:
                first = next(index for index, (x, y) in enumerate(zip(handed, sent)) if x != y)
                env.fail(f"round {round_number} port {src}: frames handed to the queues out of order at "
                         f"frame {first}: {[hex(s) for s in handed[first:first + 4]]}, sent "
                         f"{[hex(s) for s in sent[first:first + 4]]}")
        total_pairs += len(pair_ports) * PAIRS
        total_waits += waits
        total_overtakes += overtakes
        env.log.info("round %d: %d pairs in order, %d with A waiting for its chain writes, %d with B held while "
                     "A waited, %d loader frames", round_number, len(pair_ports) * PAIRS, waits, overtakes,
                     loader.sent)

    env.log.info("CE-1: %d pairs in order, %d with A waiting for chain writes, %d with B held behind A, %s",
                 total_pairs, total_waits, total_overtakes, env.model.stats)
    assert total_waits > 0, "no store-and-forward A ever waited for its chain writes"
    assert total_overtakes > 0, "no cut-through B reached the hold stage while its A still waited"
