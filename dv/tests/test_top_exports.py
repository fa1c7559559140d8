# Queue exports around grants

import sys
from pathlib import Path

from dataclasses import dataclass

import cocotb
import pytest

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

from model.geometry import CELL_BYTES, unpack_tx_user  # noqa: E402
from tb.admission import apply_settings, register, settings_with  # noqa: E402
from tb.bench import run_top  # noqa: E402
from tb.env import TopEnv  # noqa: E402
from tb.exports import LOAD_CYCLES, ExportChecker  # noqa: E402

SOURCE = 0
DESTINATION = 1
CLASS = 3
SHOWN_EDGES = LOAD_CYCLES + 3
SPEED_10G = 4
HIGH_MAX = 3000
LOW_MAX = 1500


def export_of(env, queue):
    dut = env.dut
    nonempty = int(dut.o_q_nonempty.value) >> queue & 1
    length = int(dut.o_q_head_length.value) >> (14 * queue) & 0x3FFF
    bound = int(dut.o_q_head_bound.value) >> queue & 1
    return nonempty, length, bound


async def grant_once(env, queue, label):
    """Let the scheduler take one grant, log the export at the edges after it, and return the grant."""
    scheduler = env.scheduler
    grants = []

    def take(grant):
        grants.append(grant)
        scheduler.enabled = False

    scheduler.listeners.append(take)
    scheduler.enabled = True
    await env.wait_for(lambda: grants, 2_000, f"{label}: grant", step=1)
    scheduler.listeners.remove(take)
    grant = grants[0]
    env.log.info("%s: grant at cycle %d, export length %d bound %d", label, grant.cycle, grant.length,
                 int(grant.bound))

    # Show the export at each edge after the grant
    while env.cycle() < grant.cycle + SHOWN_EDGES:
        await env.edge
        nonempty, length, bound = export_of(env, queue)
        env.log.info("%s: edge t+%d nonempty %d length %d bound %d", label, env.cycle() - grant.cycle, nonempty,
                     length, bound)
    return grant


@cocotb.test()
async def export_after_grant(dut):
    env = TopEnv(dut, watchdog=200_000)
    await env.start()
    checker = ExportChecker(env)
    forwarding = env.forwarding
    queue = DESTINATION * 8 + CLASS

    # Queue two stored frames, then grant the first one alone
    env.log.info("two stored frames on queue %d, one grant", queue)
    for length in (300, 1000):
        env.send(forwarding.unicast(SOURCE, DESTINATION, length, class_id=CLASS))
    await env.wait_for(env.sources_idle, 20_000, "stored frames sent")
    await env.cycles(200)
    await grant_once(env, queue, "stored next head")
    await env.drain(limit=20_000)

    # Grant a stored frame while a slow cut-through frame behind it is still being written
    env.log.info("a stored frame with a slow cut-through frame behind it on queue %d, one grant", queue)
    env.scheduler.enabled = False
    env.set_ingress_gaps(0.2, ports=[SOURCE])
    env.send(forwarding.unicast(SOURCE, DESTINATION, 200, class_id=CLASS))
    env.send(forwarding.unicast(SOURCE, DESTINATION, 3000, class_id=CLASS, cut_through=True))
    await env.wait_for(lambda: env.model.rx[SOURCE] is not None and env.model.rx[SOURCE].beats > 48, 20_000,
                       "cut-through frame past its sixth cell", step=1)
    await grant_once(env, queue, "cut-through next head")
    await env.drain(limit=60_000)

    # Many frames on a few queues with grants back to back
    env.log.info("mixed stored and cut-through frames with an eager scheduler")
    env.set_ingress_gaps(0.5)
    ports = env.geometry.num_ports
    rng = env.rng
    for number in range(6 * ports):
        src = number % ports
        env.send(forwarding.unicast(src, rng.randrange(2), rng.randint(1, 2500), class_id=rng.choice((2, 5)),
                                    cut_through=rng.random() < 0.5))
    await env.drain(limit=150_000)
    checker.finish()


@dataclass
class Sent:
    grant: object
    length: int
    stream: int


class DeliveryRecorder:
    """Stands in for the model at egress while a commit changes a maximum length under a running writer.

    Which cell is the first under the new maximum is free within the commit time, which the model does not
    follow, so each frame sent is checked here against its export at the grant and against the frame that was
    offered: the whole frame, or an aborted prefix of whole cells.
    """

    def __init__(self, env):
        self.env = env
        self.frames = {}
        self.sent = []
        env._deliver = self._deliver

    def expect(self, spec):
        self.frames[spec.stream] = spec

    def _deliver(self, port, frame):
        env = self.env
        grants = env.model.grants[port]
        if not grants:
            env.fail(f"port {port}: frame sent with no grant outstanding")
        grant = grants.popleft()
        data = bytes(byte for byte, keep in zip(frame.tdata, frame.tkeep) if keep)
        stream, _, abort = unpack_tx_user(frame.tuser[-1])
        spec = self.frames.get(stream)
        where = f"port {port}: frame of stream 0x{stream:03x} granted at cycle {grant.cycle}"
        if spec is None:
            env.fail(f"{where}: no such frame was sent")
        if abort:
            if len(data) % CELL_BYTES or not data or data != spec.data[: len(data)]:
                env.fail(f"{where}: aborted after {len(data)} bytes, not a prefix of whole cells")
        elif data != spec.data:
            env.fail(f"{where}: {len(data)} bytes differ from the {len(spec.data)} bytes offered")
        env.log.info("%s: export %d bound %d, sent %d bytes of %d, abort %d", where, grant.length, int(grant.bound),
                     len(data), len(spec.data), int(abort))
        if grant.bound and len(data) > grant.length:
            env.fail(f"{where}: sent {len(data)} bytes above the bound {grant.length} exported at the grant")
        if not grant.bound and len(data) != grant.length:
            env.fail(f"{where}: exported length {grant.length}, sent {len(data)}")
        delivery = Sent(grant, len(data), stream)
        self.sent.append(delivery)
        for listener in env.tx_listeners:
            listener(delivery)


async def set_max_length(env, port, length):
    settings = settings_with(env)
    settings.max_length[port] = length
    await register(env, "PORT", port, SPEED_10G << 16 | length)
    await apply_settings(env, settings)


@cocotb.test()
async def bound_after_max_length_commit(dut):
    env = TopEnv(dut, watchdog=400_000)
    await env.start()
    # Check only bound values, because the exact ones after a grant have a test of their own
    checker = ExportChecker(env, bound_only=True)
    recorder = DeliveryRecorder(env)
    forwarding = env.forwarding
    scheduler = env.scheduler
    rng = env.rng
    env.set_ingress_gaps(0.15, ports=[SOURCE])

    # Lower the maximum of a slow cut-through frame's port at several points of the frame, then grant it.
    # Lower it just after a cell boundary, so that the grant comes while the writer still runs
    for number, (length, lowered_at) in enumerate([(1700, 1544), (2000, 1608), (2500, 1928), (2200, 808),
                                                   (1984, 1736), (2400, 2056)]):
        await env.wait_for(env.sources_idle, 50_000, "previous frame taken")
        await set_max_length(env, SOURCE, HIGH_MAX)
        scheduler.enabled = False
        spec = forwarding.unicast(SOURCE, DESTINATION, length, class_id=CLASS, cut_through=True)
        recorder.expect(spec)
        env.send(spec)
        env.log.info("frame %d: %d bytes cut-through under a maximum of %d, lowered to %d after %d bytes", number,
                     length, HIGH_MAX, LOW_MAX, lowered_at)
        await env.wait_for(lambda: env.model.rx[SOURCE] is not None
                           and env.model.rx[SOURCE].beats * 8 >= lowered_at, 50_000, "writer position", step=1)
        await set_max_length(env, SOURCE, LOW_MAX)
        writing = env.model.rx[SOURCE] is not None
        env.log.info("frame %d: commit applied at cycle %d, writer %s", number, env.cycle(),
                     "still running" if writing else "done")
        scheduler.enabled = True
        await env.wait_for(lambda: any(item.stream == spec.stream for item in recorder.sent), 50_000, "frame sent")

    # Commits in the middle of several frames from two ports to one queue
    env.log.info("commits under several cut-through frames")
    await set_max_length(env, SOURCE, HIGH_MAX)
    other = SOURCE + 2
    env.set_ingress_gaps(0.3, ports=[SOURCE, other])
    scheduler.enabled = True
    for _ in range(12):
        for src in (SOURCE, other):
            spec = forwarding.unicast(src, DESTINATION, rng.randint(1400, 2600), class_id=CLASS, cut_through=True)
            recorder.expect(spec)
            env.send(spec)
    for round_number in range(8):
        await env.cycles(rng.randint(200, 600))
        await set_max_length(env, SOURCE, LOW_MAX if round_number % 2 == 0 else HIGH_MAX)
    await env.wait_for(env.sources_idle, 200_000, "frames sent")
    await env.wait_for(lambda: not any(env.model.grants) and len(recorder.sent) >= 30, 50_000, "frames delivered")
    await env.cycles(2_000)
    checker.finish()
    env.log.info("%d frames sent, %d aborted at the new maximum", len(recorder.sent),
                 sum(1 for item in recorder.sent if item.length % CELL_BYTES == 0))


@pytest.mark.parametrize("which", ["small"])
def test_top_export_after_grant(which):
    run_top(which, __file__, "export_after_grant")


@pytest.mark.parametrize("which", ["small"])
def test_top_bound_after_max_length_commit(which):
    run_top(which, __file__, "bound_after_max_length_commit")
