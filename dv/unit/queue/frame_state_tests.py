# Frame-state pipeline tests against a reference-count model

import os
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge, Timer

from queue_model import Geometry, field, join

WATCHDOG_CYCLES = 20000
# Cycles from an operation's acceptance to its lone answer or release
ANSWER_LATENCY = 3
# Frame states in one memory word
LANES = 8
# Cycles a waiting finish lets writer ends and enqueues go first
FINISH_PATIENCE = 3


class Frame:
    def __init__(self, head, copies, writing):
        self.head = head
        self.ref = copies + writing
        self.writing = writing
        self.lone = 0
        self.to_grant = copies
        self.writer_pending = bool(writing)


class Bench:
    """Drives the pipeline one cycle at a time and checks its answers three cycles later."""

    def __init__(self, dut, seed):
        self.dut = dut
        self.geo = Geometry()
        self.rng = random.Random(seed)
        self.cycle = 0
        self.frames = {}
        self.free_heads = []
        self.expect_lone = {}
        self.expect_release = {}
        self.released = []
        self.finishing = [None] * self.geo.ports
        self.granted = []
        self.writer_op = None
        self.enqueue_op = None
        self.room_rate = 0.85
        self.grant_rate = 0.3
        self.ops = 0
        self.same_entry_pairs = 0
        self.same_word_pairs = 0
        self.last_head = None
        self.before_last_head = None
        self.finish_wait = 0
        self.urgent_finishes = 0

    async def reset(self):
        dut = self.dut
        # Hold reset before the first clock edge so that no check sees the random start state
        dut.i_rst_n.value = 0
        self.drive_idle()
        await Timer(1, unit="ns")
        cocotb.start_soon(Clock(dut.i_clk, 10, unit="ns").start())
        for _ in range(4):
            await RisingEdge(dut.i_clk)
        await FallingEdge(dut.i_clk)
        dut.i_rst_n.value = 1

    def drive_idle(self):
        dut = self.dut
        dut.i_grant_valid.value = 0
        dut.i_grant_head.value = 0
        dut.i_grant_port.value = 0
        dut.i_grant_cut.value = 0
        dut.i_writer_valid.value = 0
        dut.i_writer_head.value = 0
        dut.i_writer_aborted.value = 0
        dut.i_enqueue_pending.value = 0
        dut.i_enqueue_valid.value = 0
        dut.i_enqueue_init.value = 0
        dut.i_enqueue_direct.value = 0
        dut.i_enqueue_head.value = 0
        dut.i_enqueue_refcount.value = 0
        dut.i_enqueue_writing.value = 0
        dut.i_finish_valid.value = 0
        dut.i_finish_head.value = 0
        dut.i_finish_aborted.value = 0
        dut.i_flush_valid.value = 0
        dut.i_flush_head.value = 0
        dut.i_flush_direct.value = 0
        dut.i_flush_first.value = 0
        dut.i_enqueue_hold.value = 0
        dut.i_release_room.value = 1
        dut.i_count_room.value = 0
        dut.i_finish_uncut.value = 0

    def pick_heads(self, count):
        # Heads share macros so that reads and writes of neighbours meet
        heads = list(range(0, self.geo.pages, max(1, self.geo.pages // count)))[:count]
        self.free_heads = heads

    def plan(self, allow_new=True):
        """Choose this cycle's inputs from the model."""
        rng = self.rng
        geo = self.geo
        grant = None
        live = [frame for frame in self.frames.values() if frame.to_grant > 0]
        if live and rng.random() < self.grant_rate:
            frame = rng.choice(live)
            frame.to_grant -= 1
            # Some grants are of copies cut by admission, which are never lone
            grant = (frame.head, rng.randrange(geo.ports), int(rng.random() < 0.2))

        if self.writer_op is None:
            ready = [frame for frame in self.frames.values()
                     if frame.writer_pending and frame.to_grant < frame.ref and rng.random() < 0.2]
            if ready:
                frame = rng.choice(ready)
                frame.writer_pending = False
                self.writer_op = (frame.head, rng.randrange(2))

        if self.enqueue_op is None and rng.random() < 0.3:
            choice = rng.random()
            droppable = [frame for frame in self.frames.values() if frame.to_grant > 0]
            if choice < 0.5 and self.free_heads and allow_new:
                head = self.free_heads.pop(rng.randrange(len(self.free_heads)))
                copies = rng.choice([1, 2, geo.ports, rng.randint(1, geo.ports)])
                writing = rng.randrange(2) if copies > 1 else 1
                self.enqueue_op = ("init", head, copies, writing)
            elif choice < 0.7 and droppable:
                frame = rng.choice(droppable)
                frame.to_grant -= 1
                self.enqueue_op = ("drop", frame.head, 0, 0)
            elif choice < 0.8 and self.free_heads and allow_new:
                head = self.free_heads.pop(rng.randrange(len(self.free_heads)))
                self.enqueue_op = ("direct", head, 0, 0)

        for port in range(geo.ports):
            if self.finishing[port] is None and self.granted and rng.random() < 0.5:
                self.finishing[port] = (self.granted.pop(rng.randrange(len(self.granted))), rng.randrange(2))
        return grant

    def drive(self, grant):
        dut = self.dut
        geo = self.geo
        dut.i_grant_valid.value = int(grant is not None)
        if grant is not None:
            dut.i_grant_head.value = grant[0]
            dut.i_grant_port.value = grant[1]
            dut.i_grant_cut.value = grant[2]
        dut.i_writer_valid.value = int(self.writer_op is not None)
        if self.writer_op is not None:
            dut.i_writer_head.value = self.writer_op[0]
            dut.i_writer_aborted.value = self.writer_op[1]
        # The enqueue side fires only into a free slot, as the queue top does
        room = int(self.rng.random() < self.room_rate)
        dut.i_release_room.value = room
        op = self.enqueue_op
        slot = grant is None and self.writer_op is None and room and self.finish_wait != FINISH_PATIENCE
        dut.i_enqueue_pending.value = int(op is not None)
        dut.i_enqueue_valid.value = int(op is not None and slot)
        if op is not None:
            kind, head, copies, writing = op
            dut.i_enqueue_init.value = int(kind == "init")
            dut.i_enqueue_direct.value = int(kind == "direct")
            dut.i_enqueue_head.value = head
            dut.i_enqueue_refcount.value = (copies + writing) if kind == "init" else 0
            dut.i_enqueue_writing.value = writing
        valid = [int(job is not None) for job in self.finishing]
        heads = [job[0] if job else 0 for job in self.finishing]
        aborted = [job[1] if job else 0 for job in self.finishing]
        dut.i_finish_valid.value = join(valid, 1)
        dut.i_finish_head.value = join(heads, geo.page_w)
        dut.i_finish_aborted.value = join(aborted, 1)

    def accept(self, grant):
        """Find the one operation taken this cycle and apply it to the model."""
        dut = self.dut
        geo = self.geo
        room = int(dut.i_release_room.value)
        writer_ready = int(dut.o_writer_ready.value)
        enqueue_ready = int(dut.o_enqueue_ready.value)
        finish_ready = int(dut.o_finish_ready.value)
        writer_valid = self.writer_op is not None
        enqueue_valid = self.enqueue_op is not None

        # A finish that has waited long enough goes ahead of writer ends and enqueues
        urgent = self.finish_wait == FINISH_PATIENCE
        assert writer_ready == int(grant is None and room and not urgent), \
            f"cycle {self.cycle}: writer ready {writer_ready}"
        assert enqueue_ready == int(grant is None and not writer_valid and room and not urgent), \
            f"cycle {self.cycle}: enqueue ready {enqueue_ready}"
        finishers = [port for port in range(geo.ports) if finish_ready >> port & 1]
        assert len(finishers) <= 1, f"cycle {self.cycle}: finish ready {finish_ready:b}"
        may_finish = grant is None and (urgent or (not writer_valid and not enqueue_valid)) and room
        waiting = any(job is not None for job in self.finishing)
        if finishers or not waiting or not room:
            self.finish_wait = 0
        elif not urgent:
            self.finish_wait += 1
        if finishers and urgent and (writer_valid or enqueue_valid):
            self.urgent_finishes += 1
        if finishers:
            assert may_finish and self.finishing[finishers[0]] is not None, \
                f"cycle {self.cycle}: finish taken out of turn"
        elif may_finish:
            assert all(job is None for job in self.finishing), f"cycle {self.cycle}: waiting finish not taken"

        due = self.cycle + ANSWER_LATENCY
        if grant is not None:
            head, port, cut = grant
            frame = self.frames[head]
            lone = int(frame.ref - frame.writing == 1 and not cut)
            frame.lone = lone
            self.granted.append(head)
            self.expect_lone[due] = (port, lone)
            self.note(head)
        elif writer_valid and writer_ready:
            head, aborted = self.writer_op
            frame = self.frames[head]
            assert frame.writing
            frame.writing = 0
            self.decrement(frame, due)
            self.writer_op = None
            self.note(head)
        elif enqueue_valid and enqueue_ready:
            kind, head, copies, writing = self.enqueue_op
            if kind == "init":
                self.frames[head] = Frame(head, copies, writing)
            elif kind == "drop":
                self.decrement(self.frames[head], due)
            else:
                self.expect_release[due] = (head, 0)
                self.free_heads.append(head)
            self.enqueue_op = None
            self.note(head)
        elif finishers:
            port = finishers[0]
            head, _ = self.finishing[port]
            self.decrement(self.frames[head], due)
            self.finishing[port] = None
            self.note(head)

    def note(self, head):
        self.ops += 1
        if head == self.last_head:
            self.same_entry_pairs += 1
        recent = [h for h in (self.last_head, self.before_last_head) if h is not None]
        if any(h != head and h // LANES == head // LANES for h in recent):
            self.same_word_pairs += 1
        self.before_last_head = self.last_head
        self.last_head = head

    def decrement(self, frame, due):
        assert frame.ref > 0
        frame.ref -= 1
        if frame.ref == 0 and not frame.writing:
            self.expect_release[due] = (frame.head, frame.lone)
            del self.frames[frame.head]
            self.free_heads.append(frame.head)

    def check_outputs(self):
        dut = self.dut
        geo = self.geo
        lone_valid = int(dut.o_lone_valid.value)
        lone = int(dut.o_lone.value)
        want = self.expect_lone.pop(self.cycle, None)
        if want is None:
            assert lone_valid == 0, f"cycle {self.cycle}: unexpected lone answer {lone_valid:b}"
        else:
            port, value = want
            assert lone_valid == 1 << port, f"cycle {self.cycle}: lone valid {lone_valid:b}, want port {port}"
            assert field(lone, port, 1) == value, f"cycle {self.cycle}: lone {field(lone, port, 1)}, want {value}"
        release_valid = int(dut.o_release_valid.value)
        want = self.expect_release.pop(self.cycle, None)
        if want is None:
            assert release_valid == 0, f"cycle {self.cycle}: unexpected release of {int(dut.o_release_head.value)}"
        else:
            assert release_valid == 1, f"cycle {self.cycle}: release of {want[0]} missing"
            got = (int(dut.o_release_head.value), int(dut.o_release_head_only.value))
            assert got == want, f"cycle {self.cycle}: release {got}, want {want}"
            self.released.append(got[0])

    async def step(self, allow_new=True):
        grant = self.plan(allow_new)
        self.drive(grant)
        await ReadOnly()
        self.check_outputs()
        self.accept(grant)
        await FallingEdge(self.dut.i_clk)
        self.cycle += 1
        assert self.cycle < WATCHDOG_CYCLES, "cycle watchdog expired"

    async def drain(self):
        # Let every frame finish, then check nothing is left over
        for _ in range(4000):
            await self.step(allow_new=False)
            if not self.frames and not self.expect_release and self.enqueue_op is None:
                break
        for _ in range(4):
            await self.step(allow_new=False)
        assert not self.frames, f"frames never released: {sorted(self.frames)}"
        assert not self.expect_release and not self.expect_lone


def seed_of(name):
    return int(os.environ.get("QUEUE_SEED", "1")) * 7919 + sum(map(ord, name))


@cocotb.test()
async def random_operations(dut):
    """Random mix of every operation over a few shared entries."""
    bench = Bench(dut, seed_of("random_operations"))
    bench.pick_heads(6)
    await bench.reset()
    for cycle in range(3000):
        await bench.step()
        if cycle % 1000 == 999:
            dut._log.info("cycle %d: %d operations, %d back to back on one entry, %d releases",
                          bench.cycle, bench.ops, bench.same_entry_pairs, len(bench.released))
    await bench.drain()
    assert bench.same_entry_pairs > 100, "too few back-to-back updates of one entry"
    assert bench.urgent_finishes > 0, "no finish went ahead of a writer end or an enqueue"
    dut._log.info("done: %d operations, %d back to back, %d releases, %d finishes ahead of a writer end or an enqueue",
                  bench.ops, bench.same_entry_pairs, len(bench.released), bench.urgent_finishes)


@cocotb.test()
async def one_entry_back_to_back(dut):
    """Broadcast frames on one entry: every walker finishes in the same cycle."""
    bench = Bench(dut, seed_of("one_entry_back_to_back"))
    bench.room_rate = 1.0
    bench.grant_rate = 0.0
    geo = bench.geo
    await bench.reset()
    for round_index in range(8):
        head = 5
        writing = round_index % 2
        bench.free_heads = [head]
        bench.enqueue_op = ("init", bench.free_heads.pop(), geo.ports, writing)
        await bench.step(allow_new=False)
        # Grant every copy on consecutive cycles
        frame = bench.frames[head]
        frame.writer_pending = False
        for port in range(geo.ports):
            frame.to_grant -= 1
            grant = (head, port, 0)
            bench.drive(grant)
            await ReadOnly()
            bench.check_outputs()
            bench.accept(grant)
            await FallingEdge(dut.i_clk)
            bench.cycle += 1
        # Every walker finishes at once
        bench.finishing = [(head, 0) for _ in range(geo.ports)]
        bench.granted = []
        for _ in range(geo.ports + 6):
            await bench.step(allow_new=False)
        if writing:
            assert head in bench.frames and bench.frames[head].ref == 1
            bench.writer_op = (head, 1)
            bench.frames[head].writer_pending = False
            for _ in range(6):
                await bench.step(allow_new=False)
        assert head not in bench.frames, f"round {round_index}: frame not released"
        assert bench.released.count(head) == round_index + 1, f"round {round_index}: releases {bench.released}"
    dut._log.info("done: %d rounds, %d releases", 8, len(bench.released))


@cocotb.test()
async def word_neighbours(dut):
    """Frames whose states share memory words, updated one and two cycles apart."""
    bench = Bench(dut, seed_of("word_neighbours"))
    bench.free_heads = [LANES * word + lane for word in (0, 1) for lane in range(LANES)][:12]
    bench.grant_rate = 0.4
    await bench.reset()
    for cycle in range(3000):
        await bench.step()
        if cycle % 1000 == 999:
            dut._log.info("cycle %d: %d operations, %d on a word updated one or two operations before, %d releases",
                          bench.cycle, bench.ops, bench.same_word_pairs, len(bench.released))
    await bench.drain()
    assert bench.same_word_pairs > 200, "too few updates of neighbours in one word"
    dut._log.info("done: %d operations, %d on a shared word, %d back to back on one entry, %d releases", bench.ops,
                  bench.same_word_pairs, bench.same_entry_pairs, len(bench.released))
