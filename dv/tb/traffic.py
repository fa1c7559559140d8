# Forwarding-pipeline stand-in: frames and their ingress tuser

import random
from dataclasses import dataclass, field

import cocotb
from cocotbext.axi import AxiStreamFrame

from model.geometry import BEAT_BYTES, pack_rx_user

GREEN = 0
YELLOW = 1
RED = 2


@dataclass
class FrameSpec:
    src: int
    data: bytes
    port_map: int
    stream: int = 0
    class_id: int = 0
    color: int = GREEN
    cut_through: bool = False
    error: bool = False
    keep: list | None = None
    noise: bool = False
    tag: str = ""
    extra: dict = field(default_factory=dict)

    @property
    def user(self):
        return pack_rx_user(self.port_map, self.stream, self.class_id, self.color, self.cut_through, False)


def random_data(rng, length):
    return bytes(rng.getrandbits(8) for _ in range(length))


def to_axis(spec, rng, user_w):
    """Build the AXI stream frame: tuser of the first beat, error on the last, other beats random when noise is set."""
    length = len(spec.data)
    beats = (length + BEAT_BYTES - 1) // BEAT_BYTES
    users = []
    for beat in range(beats):
        value = spec.user
        if beat > 0 and spec.noise:
            value = rng.getrandbits(user_w) & ~1
        if beat == beats - 1:
            value = (value & ~1) | int(spec.error)
        lanes = min(BEAT_BYTES, length - beat * BEAT_BYTES)
        users += [value] * lanes
    frame = AxiStreamFrame(tdata=spec.data, tuser=users)
    if spec.keep is not None:
        frame.tkeep = list(spec.keep)
    return frame


def keep_gap(rng, length):
    """Per-byte tkeep with one illegal pattern: a hole in a full beat, or a broken last beat."""
    keep = [1] * length
    beats = (length + BEAT_BYTES - 1) // BEAT_BYTES
    beat = rng.randrange(beats)
    start = beat * BEAT_BYTES
    lanes = min(BEAT_BYTES, length - start)
    if beat == beats - 1:
        if lanes == 1:
            keep[start] = 0
        else:
            keep[start + rng.randrange(lanes - 1)] = 0
    else:
        keep[start + rng.randrange(lanes)] = 0
    return keep, beat


class Forwarding:
    """Picks tuser fields for frames the way a forwarding pipeline would."""

    def __init__(self, geometry, rng=None):
        self.geometry = geometry
        self.rng = rng or random.Random()
        self.stream = [0] * geometry.num_ports

    def next_stream(self, src):
        # Stream IDs carry the ingress port and a sequence, which makes mismatches easy to read
        self.stream[src] = (self.stream[src] + 1) % 256
        return (src << 8) | self.stream[src]

    def unicast(self, src, dst, length, **fields):
        return self.frame(src, 1 << dst, length, **fields)

    def frame(self, src, port_map, length, data=None, **fields):
        if data is None:
            data = random_data(self.rng, length)
        fields.setdefault("stream", self.next_stream(src))
        return FrameSpec(src=src, data=data, port_map=port_map, **fields)

    def random_map(self, multicast_share=0.3):
        ports = self.geometry.num_ports
        if self.rng.random() < multicast_share:
            port_map = 0
            while bin(port_map).count("1") < 2:
                port_map = self.rng.getrandbits(ports)
            return port_map
        return 1 << self.rng.randrange(ports)


class TrafficLoop:
    """Sends frames from the _run loop of a subclass between start() and stop()."""

    def __init__(self, env):
        self.env = env
        self.running = False
        self.sent = 0

    def start(self):
        self.running = True
        cocotb.start_soon(self._run())

    def stop(self):
        self.running = False


class Background(TrafficLoop):
    """Keeps a few ingress ports busy with short unicast frames, so freed pages are taken again at once."""

    def __init__(self, env, sources, destinations, lengths=(64, 512), classes=range(6)):
        super().__init__(env)
        self.sources = list(sources)
        self.destinations = list(destinations)
        self.lengths = lengths
        self.classes = list(classes)

    async def _run(self):
        env = self.env
        rng = env.rng
        while self.running:
            for port in self.sources:
                if env.sources[port].count() < 2:
                    env.send(env.forwarding.unicast(port, rng.choice(self.destinations), rng.randint(*self.lengths),
                                                    class_id=rng.choice(self.classes)))
                    self.sent += 1
            await env.cycles(16)
