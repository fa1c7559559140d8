# Charge returns of lone walkers behind a held last beat

import sys
from pathlib import Path

import cocotb
import pytest
from cocotb.triggers import Timer
from cocotbext.axi import AxiStreamFrame

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

from tb.admission import check_idle_accounts, register  # noqa: E402
from tb.bench import run_top  # noqa: E402
from tb.env import CLOCK_PS, TopEnv  # noqa: E402

SOURCE = 0
DESTINATION = 2
CLASS = 1
HOLD_LIMIT = 2_000
C_WAIT = 200

# Frame lengths of A, B and C, and the cycles from C's grant to the release of A's last beat
CASES = [((1472, 37, 6), 0), ((1472, 37, 6), 1), ((1472, 37, 6), 2), ((600, 40, 40), 0), ((1000, 100, 8), 0)]


class HeldSink:
    """Takes the place of one port's stream sink and drives i_tx_tready itself, so that the last beat of a frame
    can be held in the port's output for as long as the test wants.

    The sink of the environment decides tready from a pause flag sampled a cycle ahead, which cannot stop exactly at
    a last beat. This one sets tready just after each edge from the beat the port offers then.
    """

    def __init__(self, env, port):
        self.env = env
        self.port = port
        self.hold_last = False
        self.holding_since = None
        self.release_at = None
        sink = env.sinks[port]
        if sink._run_cr is not None:
            sink._run_cr.cancel()
            sink._run_cr = None
        dut = env.dut
        self.tvalid = getattr(dut, f"tx{port}_tvalid")
        self.tready = getattr(dut, f"tx{port}_tready")
        self.tdata = getattr(dut, f"tx{port}_tdata")
        self.tkeep = getattr(dut, f"tx{port}_tkeep")
        self.tlast = getattr(dut, f"tx{port}_tlast")
        self.tuser = getattr(dut, f"tx{port}_tuser")
        self.frame = None
        self.frames = 0
        self.tready.value = 1
        cocotb.start_soon(self._run())

    async def _run(self):
        ready = 1
        while True:
            await self.env.edge
            cycle = self.env.cycle()

            # Take the beat of this edge
            if ready and self.tvalid.value.is_resolvable and int(self.tvalid.value):
                if self.frame is None:
                    self.frame = AxiStreamFrame(bytearray(), [], [], [], [])
                    self.frame.sim_time_start = cycle * CLOCK_PS
                data = int(self.tdata.value)
                keep = int(self.tkeep.value)
                user = int(self.tuser.value)
                for lane in range(8):
                    self.frame.tdata.append(data >> (8 * lane) & 0xFF)
                    self.frame.tkeep.append(keep >> lane & 1)
                    self.frame.tuser.append(user)
                if int(self.tlast.value):
                    self.frame.sim_time_end = cycle * CLOCK_PS
                    self.env._deliver(self.port, self.frame)
                    self.frame = None
                    self.frames += 1

            # Drive tready for the next edge from the beat offered after this one
            await Timer(1, unit="ps")
            if self.release_at is not None and cycle >= self.release_at:
                self.release()
            offered = self.tvalid.value.is_resolvable and int(self.tvalid.value)
            last = offered and self.tlast.value.is_resolvable and int(self.tlast.value)
            ready = 0 if self.hold_last and last else 1
            if not ready and self.holding_since is None:
                self.holding_since = cycle
                self.env.log.info("port %d: last beat held from cycle %d", self.port, cycle)
            self.tready.value = ready

    def release(self):
        self.hold_last = False
        self.holding_since = None
        self.release_at = None


@cocotb.test()
async def returns_behind_held_last_beat(dut):
    env = TopEnv(dut, watchdog=400_000)
    await env.start()
    forwarding = env.forwarding
    scheduler = env.scheduler
    scheduler.max_outstanding = 4
    held = HeldSink(env, DESTINATION)
    grants = []
    release = {}

    def granted(grant):
        # Release A's last beat a set number of cycles after C's grant
        if grant.port == DESTINATION:
            grants.append(grant)
            if len(grants) == 3 and held.hold_last:
                held.release_at = grant.cycle + release["delay"]

    scheduler.listeners.append(granted)

    for lengths, delay in CASES:
        # Queue a multi-cell frame and two short frames, all lone copies on one queue
        env.log.info("frames of %s bytes from port %d to port %d, A's last beat released %d cycles after C's "
                     "grant", lengths, SOURCE, DESTINATION, delay)
        scheduler.enabled = False
        grants.clear()
        release["delay"] = delay
        sent = held.frames
        for length in lengths:
            env.send(forwarding.unicast(SOURCE, DESTINATION, length, class_id=CLASS))
        await env.wait_for(env.sources_idle, 10_000, "frames sent")
        await env.cycles(100)

        # Hold A's last beat until C is granted. The port need not take C while it holds that beat, so release it
        # after a while if C has not come.
        held.hold_last = True
        scheduler.enabled = True
        await env.wait_for(lambda: held.holding_since is not None, HOLD_LIMIT, "A's last beat held", step=1)
        waited = 0
        while len(grants) < 3 and waited < C_WAIT:
            await env.cycles(1)
            waited += 1
        if len(grants) < 3:
            env.log.info("C not granted within %d cycles of the hold, releasing A's last beat", C_WAIT)
            held.release()
        await env.wait_for(lambda: held.frames >= sent + 3, HOLD_LIMIT, "A, B and C sent")
        env.log.info("grants at cycles %s", [grant.cycle for grant in grants])

        # Grant the port again, where the held pages of the walkers are checked
        env.send(forwarding.unicast(SOURCE, DESTINATION, 200, class_id=CLASS))
        await env.drain(limit=20_000)

        # Every account must read zero with no traffic
        uncharged = await register(env, "UNCHARGED_PAGES") & 0xFFFF
        shared = await register(env, "SHARED_USE") & 0xFFFF
        env.log.info("idle: UNCHARGED_PAGES %d, SHARED_USE %d", uncharged, shared)
        if uncharged or shared:
            env.fail(f"UNCHARGED_PAGES {uncharged} and SHARED_USE {shared} with no traffic, both must be 0")
    await check_idle_accounts(env)


@pytest.mark.parametrize("which", ["small"])
def test_top_held_last_beat_returns(which):
    run_top(which, __file__, "returns_behind_held_last_beat")
