# Frame-state tests against the frame-state model

import os
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge, Timer

from queue_model import FrameStateModel, Geometry, join

WATCHDOG_CYCLES = 60000
# Frame states in one memory word
LANES = 8
# Macro copies in the order of the access nets: W-writer, W-readers, W-grant, R-readers, R-writer, R-grant
COPY_NAMES = ["W-writer", "W-readers", "W-grant", "R-readers", "R-writer", "R-grant"]


class Frame:
    def __init__(self, head, copies, writing):
        self.head = head
        self.copies = copies
        self.writing = writing
        self.init_cycle = None
        self.fates = []
        self.writer_pending = bool(writing)
        self.releases = 0
        self.cells = cells_of_head(head)


def cells_of_head(head):
    """Cells that a frame at a head carries, so that a release shows which frame's cells it took."""
    return head * 37 % 256 + 1


class Bench:
    """Drives the three ports, checks every selection against the model's arbitration and every release and
    lone answer against its decisions."""

    def __init__(self, dut, seed):
        self.dut = dut
        self.geo = Geometry()
        self.ports = self.geo.ports
        self.rng = random.Random(seed)
        self.model = FrameStateModel(self.ports)
        self.cycle = 0
        self.random_on = True
        self.free_heads = []
        self.frames = {}
        self.expect = {}
        self.history = {}
        self.released = []
        # Requests held until their port takes them
        self.init_request = None
        self.writer_request = None
        self.finish_requests = [None] * self.ports
        self.flush_request = None
        self.drop_request = None
        self.grant_request = None
        # Walkers between their grant and their finish request
        self.walkers = [None] * self.ports
        self.flush_slots = False
        self.grant_rate = 0.4
        self.new_rate = 0.3
        self.stats = dict(grants=0, lone=0, head_only=0, inits=0, writer_ends=0, finishes=0, flushes=0, drops=0,
                          directs=0, joined=0, two_releases=0, same_entry=0, same_word=0, reads=[0] * 6, writes=[0] * 6)
        self.last_heads = []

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
        for name in ("i_grant_valid", "i_grant_head", "i_grant_port", "i_grant_cut", "i_init_valid", "i_init_head",
                     "i_init_copies", "i_init_writing", "i_writer_valid", "i_writer_head", "i_writer_stamp",
                     "i_finish_valid", "i_finish_head", "i_finish_lone", "i_finish_cut", "i_finish_stamp", "i_flush_valid",
                     "i_flush_first", "i_flush_head", "i_flush_direct", "i_flush_stamp", "i_drop_valid",
                     "i_drop_head", "i_drop_direct", "i_drop_stamp", "i_init_cells", "i_writer_cells",
                     "i_flush_cells", "i_drop_cells"):
            getattr(dut, name).value = 0

    # Requests

    def new_frame(self, head, copies, writing):
        frame = Frame(head, copies, writing)
        self.frames[head] = frame
        self.init_request = frame
        return frame

    def planned(self, frame):
        """Give each copy of a frame whose init was taken a fate: walked, flushed or dropped."""
        rng = self.rng
        frame.fates = [rng.choice(["walk", "walk", "walk", "flush", "drop"]) for _ in range(frame.copies)]

    def plan(self):
        rng = self.rng
        self.flush_first = False
        if not self.random_on:
            return
        if self.init_request is None and self.free_heads and rng.random() < self.new_rate:
            head = self.free_heads.pop(rng.randrange(len(self.free_heads)))
            if rng.random() < 0.15:
                # An unshared frame, released by the flush or the enqueue without the frame state
                if rng.random() < 0.5 and self.flush_request is None:
                    self.flush_request = ("direct", head)
                elif self.drop_request is None:
                    self.drop_request = ("direct", head)
                else:
                    self.free_heads.append(head)
            else:
                copies = rng.choice([1, 2, self.ports, rng.randint(1, self.ports)])
                writing = 1 if copies == 1 else rng.randrange(2)
                self.new_frame(head, copies, writing)
        started = [f for f in self.frames.values() if f.init_cycle is not None and f.init_cycle < self.cycle]
        # Copies that end by flush or drop, one request of each kind at a time
        if self.flush_request is None:
            choices = [f for f in started if "flush" in f.fates]
            if choices and rng.random() < 0.3:
                frame = rng.choice(choices)
                frame.fates.remove("flush")
                self.flush_request = ("flush", frame.head)
        if self.drop_request is None:
            choices = [f for f in started if "drop" in f.fates]
            if choices and rng.random() < 0.3:
                frame = rng.choice(choices)
                frame.fates.remove("drop")
                self.drop_request = ("drop", frame.head)
        # Grants to idle walkers, one a cycle
        idle = [p for p in range(self.ports) if self.walkers[p] is None and self.finish_requests[p] is None]
        choices = [f for f in started if "walk" in f.fates]
        if choices and idle and rng.random() < self.grant_rate:
            frame = rng.choice(choices)
            frame.fates.remove("walk")
            self.grant_request = (frame.head, rng.choice(idle), int(rng.random() < 0.2))
        # Walkers that have their lone answer finish after a while
        for port, walker in enumerate(self.walkers):
            if walker is not None and walker[1] is not None and self.cycle >= walker[2]:
                self.finish_requests[port] = (walker[0], walker[1], int(rng.random() < 0.1))
                self.walkers[port] = None
        # Writer ends
        if self.writer_request is None:
            choices = [f for f in started if f.writer_pending]
            if choices and rng.random() < 0.15:
                frame = rng.choice(choices)
                frame.writer_pending = False
                self.writer_request = frame.head
        if self.flush_slots:
            self.flush_first = (self.cycle % 3 == 0)

    def drive(self):
        dut = self.dut
        geo = self.geo
        grant = self.grant_request
        dut.i_grant_valid.value = int(grant is not None)
        if grant is not None:
            dut.i_grant_head.value, dut.i_grant_port.value, dut.i_grant_cut.value = grant
        writer_valid = self.writer_request is not None
        dut.i_writer_valid.value = int(writer_valid)
        dut.i_writer_head.value = self.writer_request or 0
        dut.i_writer_cells.value = cells_of_head(self.writer_request or 0)
        # The enqueue fires an init only when the port is ready, which the model predicts
        frame = self.init_request
        self.init_fired = frame is not None and self.model.init_ready(writer_valid)
        dut.i_init_valid.value = int(self.init_fired)
        if frame is not None:
            dut.i_init_head.value = frame.head
            dut.i_init_copies.value = frame.copies
            dut.i_init_writing.value = frame.writing
            # A frame still being written has no final length yet, so give it cells its release must not show
            dut.i_init_cells.value = 0 if frame.writing else frame.cells
        finishes = self.finish_requests
        dut.i_finish_valid.value = join([int(job is not None) for job in finishes], 1)
        dut.i_finish_head.value = join([job[0] if job else 0 for job in finishes], geo.page_w)
        dut.i_finish_lone.value = join([job[1] if job else 0 for job in finishes], 1)
        dut.i_finish_cut.value = join([job[2] if job else 0 for job in finishes], 1)
        dut.i_flush_valid.value = int(self.flush_request is not None)
        dut.i_flush_first.value = int(self.flush_first)
        if self.flush_request is not None:
            dut.i_flush_head.value = self.flush_request[1]
            dut.i_flush_direct.value = int(self.flush_request[0] == "direct")
            dut.i_flush_cells.value = cells_of_head(self.flush_request[1]) if self.flush_request[0] == "direct" else 0
        dut.i_drop_valid.value = int(self.drop_request is not None)
        if self.drop_request is not None:
            dut.i_drop_head.value = self.drop_request[1]
            dut.i_drop_direct.value = int(self.drop_request[0] == "direct")
            dut.i_drop_cells.value = cells_of_head(self.drop_request[1]) if self.drop_request[0] == "direct" else 0

    # Checks

    def check_outputs(self):
        dut = self.dut
        releases, answers = self.expect.pop(self.cycle, ([None, None], []))
        valid = int(dut.o_release_valid.value)
        heads = int(dut.o_release_head.value)
        head_only = int(dut.o_release_head_only.value)
        cells = int(dut.o_release_cells.value)
        page_w = self.geo.page_w
        cell_w = self.geo.cell_count_w
        for index in range(2):
            want = releases[index]
            got = None
            if valid >> index & 1:
                got = (heads >> (index * page_w) & ((1 << page_w) - 1), head_only >> index & 1)
                got_cells = cells >> (index * cell_w) & ((1 << cell_w) - 1)
                assert got_cells == cells_of_head(got[0]), \
                    f"cycle {self.cycle}: release {index} of head {got[0]} with {got_cells} cells, want " \
                    f"{cells_of_head(got[0])}"
            assert got == want, f"cycle {self.cycle}: release {index} {got}, want {want}"
            if got is not None:
                self.released.append(got[0])
                self.stats["head_only"] += got[1]
                if got[0] in self.frames:
                    self.frames[got[0]].releases += 1
                    del self.frames[got[0]]
                self.free_heads.append(got[0])
        self.stats["two_releases"] += int(releases[0] is not None and releases[1] is not None)
        lone_valid = int(dut.o_lone_valid.value)
        lone = int(dut.o_lone.value)
        want_valid = sum(1 << walker for walker, _ in answers)
        assert lone_valid == want_valid, f"cycle {self.cycle}: lone valid {lone_valid:b}, want {want_valid:b}"
        for walker, value in answers:
            got = lone >> walker & 1
            assert got == value, f"cycle {self.cycle}: walker {walker} lone {got}, want {value}"
            self.stats["lone"] += got
            job = self.walkers[walker]
            self.walkers[walker] = (job[0], got, self.cycle + self.rng.choice([0, 1, 3, 8, 20]))

    def check_access(self):
        """Each copy is read by its own port only and written by its part's owner only, so no copy sees more
        than one read and one write in a cycle; check the nets against the port activity."""
        dut = self.dut
        reads = int(dut.access_read.value)
        writes = int(dut.access_write.value)
        read_ops = self.history.get(self.cycle - 1, {})
        write_ops = self.history.get(self.cycle - 3, {})
        writer_read = int("writer" in read_ops)
        readers_read = int(read_ops.get("readers", "direct") != "direct")
        grant_read = int("grant" in read_ops)
        want_reads = (writer_read | readers_read << 1 | grant_read << 2 | readers_read << 3 | writer_read << 4 |
                      grant_read << 5)
        writer_write = int("writer" in write_ops)
        readers_write = int(write_ops.get("readers", "direct") != "direct")
        want_writes = writer_write * 0b000111 | readers_write * 0b111000
        assert reads == want_reads, f"cycle {self.cycle}: macro reads {reads:06b}, want {want_reads:06b}"
        assert writes == want_writes, f"cycle {self.cycle}: macro writes {writes:06b}, want {want_writes:06b}"
        for copy in range(6):
            self.stats["reads"][copy] += reads >> copy & 1
            self.stats["writes"][copy] += writes >> copy & 1

    def take(self):
        """Check what each port took this cycle against the model and hand it to the model."""
        dut = self.dut
        model = self.model
        ops = {}
        # Grant port: always taken
        if self.grant_request is not None:
            head, walker, cut = self.grant_request
            model.schedule(self.cycle, "grant", (head, walker, cut))
            self.walkers[walker] = (head, None, None)
            self.grant_request = None
            self.stats["grants"] += 1
            ops["grant"] = head
        # Writer port: the init when it fired, else a waiting writer end
        writer_valid = self.writer_request is not None
        want_init_ready = int(model.init_ready(writer_valid))
        got_init_ready = int(dut.o_init_ready.value)
        assert got_init_ready == want_init_ready, \
            f"cycle {self.cycle}: init ready {got_init_ready}, want {want_init_ready}"
        writer_ready = int(dut.o_writer_ready.value)
        assert writer_ready == int(writer_valid and not self.init_fired), \
            f"cycle {self.cycle}: writer ready {writer_ready}"
        model.writer_taken(self.init_fired, writer_valid)
        if self.init_fired:
            frame = self.init_request
            model.schedule(self.cycle, "writer", ("init", frame.head, frame.copies, frame.writing))
            frame.init_cycle = self.cycle
            self.planned(frame)
            self.init_request = None
            self.stats["inits"] += 1
            ops["writer"] = frame.head
        elif writer_valid:
            model.schedule(self.cycle, "writer", ("end", self.writer_request, 0, 0))
            self.stats["writer_ends"] += 1
            ops["writer"] = self.writer_request
            self.writer_request = None
        # Readers' port: round robin, the flush first in its own slot
        requests = [job is not None for job in self.finish_requests]
        requests += [self.flush_request is not None, self.drop_request is not None]
        want = model.pick_reader(requests, self.flush_first)
        got = int(dut.o_finish_ready.value) | int(dut.o_flush_ready.value) << self.ports | \
            int(dut.o_drop_ready.value) << (self.ports + 1)
        taken = set()
        if want is not None:
            described = [(job[0], "finish", job[2]) if job else None for job in self.finish_requests]
            described.append((self.flush_request[1], self.flush_request[0], 0) if self.flush_request else None)
            described.append((self.drop_request[1], self.drop_request[0], 0) if self.drop_request else None)
            taken = model.joined(want, described)
        want_bits = sum(1 << index for index in taken)
        assert got == want_bits, f"cycle {self.cycle}: readers' port took {got:b}, want {want_bits:b}"
        if want is not None:
            lone = 0
            head = None
            kind = None
            for index in sorted(taken, key=lambda index: index != want):
                if index < self.ports:
                    request_head, request_lone, _ = self.finish_requests[index]
                    lone |= request_lone
                    request_kind = "finish"
                    self.finish_requests[index] = None
                    self.stats["finishes"] += 1
                else:
                    request = self.flush_request if index == self.ports else self.drop_request
                    request_kind, request_head = request
                    if request_kind == "direct":
                        self.stats["directs"] += 1
                    else:
                        self.stats["flushes" if request_kind == "flush" else "drops"] += 1
                    if index == self.ports:
                        self.flush_request = None
                    else:
                        self.drop_request = None
                head = request_head if head is None else head
                kind = request_kind if kind is None else kind
            self.stats["joined"] += len(taken) - 1
            op = (kind, head, lone, len(taken))
            if op[0] != "direct":
                frame = self.frames.get(op[1])
                assert frame is not None and frame.init_cycle is not None and frame.init_cycle < self.cycle, \
                    f"cycle {self.cycle}: bench offered a readers' operation before its frame's init"
            model.schedule(self.cycle, "readers", op)
            ops["readers"] = op[0]
            self.note(op[1])
        self.history[self.cycle] = ops
        self.history.pop(self.cycle - 4, None)

    def note(self, head):
        if self.last_heads and self.last_heads[-1] == head:
            self.stats["same_entry"] += 1
        if any(h != head and h // LANES == head // LANES for h in self.last_heads):
            self.stats["same_word"] += 1
        self.last_heads = (self.last_heads + [head])[-2:]

    async def step(self):
        self.plan()
        self.drive()
        await ReadOnly()
        self.check_outputs()
        self.check_access()
        self.take()
        decided = self.model.decide(self.cycle)
        if decided != ([None, None], []):
            self.expect[self.cycle + 1] = decided
        await FallingEdge(self.dut.i_clk)
        self.cycle += 1
        assert self.cycle < WATCHDOG_CYCLES, "cycle watchdog expired"

    async def steps(self, count):
        for _ in range(count):
            await self.step()

    async def drain(self, limit=6000):
        """Let every frame end, then check that nothing is left over."""
        self.new_rate = 0.0
        for _ in range(limit):
            await self.step()
            busy = (self.frames or self.expect or self.init_request or self.writer_request or self.flush_request or
                    self.drop_request or any(self.finish_requests) or any(self.walkers) or self.grant_request)
            if not busy:
                break
        await self.steps(4)
        assert not self.frames, f"frames never released: {sorted(self.frames)}"
        assert not self.model.frames, f"model frames never released: {sorted(self.model.frames)}"
        assert not self.expect


def seed_of(name):
    return int(os.environ.get("QUEUE_SEED", "1")) * 7919 + sum(map(ord, name))


async def random_run(dut, name, heads, cycles, flush_slots=False):
    bench = Bench(dut, seed_of(name))
    bench.free_heads = list(heads)
    bench.flush_slots = flush_slots
    await bench.reset()
    for cycle in range(cycles):
        await bench.step()
        if cycle % 1000 == 999:
            dut._log.info("%s: cycle %d, %d releases, %s", name, bench.cycle, len(bench.released), bench.stats)
    await bench.drain()
    dut._log.info("%s: done at cycle %d, %d releases, %s", name, bench.cycle, len(bench.released), bench.stats)
    return bench


@cocotb.test()
async def random_operations(dut):
    """Random mix of every operation on every port over a few heads, so that one frame meets itself."""
    geo = Geometry()
    bench = await random_run(dut, "random_operations",
                             range(0, geo.pages, geo.pages // 6), 4000)
    stats = bench.stats
    assert stats["same_entry"] > 100, f"too few back-to-back readers' operations on one entry: {stats}"
    assert stats["two_releases"] > 0, f"no cycle released from both ports: {stats}"
    assert stats["head_only"] > 0 and stats["directs"] > 0 and stats["drops"] > 0, f"paths not all taken: {stats}"


@cocotb.test()
async def word_neighbours(dut):
    """Frames whose states share memory words, updated one and two cycles apart on every port."""
    bench = await random_run(dut, "word_neighbours", [LANES * word + lane for word in (0, 1) for lane in range(6)],
                             4000)
    assert bench.stats["same_word"] > 200, f"too few updates of neighbours in one word: {bench.stats}"


@cocotb.test()
async def flush_slots(dut):
    """Random operations while the flush takes a slot of its own every third cycle."""
    geo = Geometry()
    bench = await random_run(dut, "flush_slots", range(3, geo.pages, geo.pages // 10), 3000, flush_slots=True)
    assert bench.stats["flushes"] > 50, f"too few flushed copies: {bench.stats}"


@cocotb.test()
async def one_entry_back_to_back(dut):
    """Broadcast frames on one entry: every walker asks to finish in the same cycle."""
    bench = Bench(dut, seed_of("one_entry_back_to_back"))
    bench.random_on = False
    ports = bench.ports
    await bench.reset()
    head = 5
    for round_index in range(8):
        writing = round_index % 2
        frame = bench.new_frame(head, ports, writing)
        await bench.step()
        # Grant every copy on consecutive cycles, then every walker asks to finish at once
        for port in range(ports):
            bench.grant_request = (head, port, 0)
            await bench.step()
        await bench.steps(4)
        for port in range(ports):
            bench.finish_requests[port] = (head, bench.walkers[port][1], 0)
            bench.walkers[port] = None
        await bench.steps(ports + 4)
        if writing:
            assert head in bench.frames, f"round {round_index}: frame released before its writer end"
            bench.writer_request = head
            await bench.steps(5)
        assert head not in bench.frames and frame.releases == 1, f"round {round_index}: frame not released once"
    assert bench.released.count(head) == 8, f"releases {bench.released}"


async def meeting(bench, kind, offset):
    """A writer end and the last copy's end of one frame, the copy's end selected offset cycles after the writer
    end. Returns the index of the port that released it."""
    head = bench.free_heads.pop(0)
    frame = bench.new_frame(head, 1, 1)
    await bench.step()
    await bench.steps(2)
    requests = {}
    requests[max(0, -offset)] = "writer"
    requests[max(0, offset)] = kind if offset != 0 else "both"
    before = len(bench.released)
    for cycle in range(max(0, offset, -offset) + 1):
        what = requests.get(cycle)
        if what in ("writer", "both"):
            bench.writer_request = head
            frame.writer_pending = False
        if what in (kind, "both"):
            if kind == "finish":
                bench.finish_requests[0] = (head, 0, 0)
            elif kind == "flush":
                bench.flush_request = ("flush", head)
            else:
                bench.drop_request = ("drop", head)
        await bench.step()
    await bench.steps(6)
    released = bench.released[before:]
    assert released == [head], f"{kind} at {offset:+d} cycles from the writer end: releases {released}"
    return head


@cocotb.test()
async def writer_end_meets_last_copy(dut):
    """A writer end and the last finish, flush or drop of one frame selected in the same cycle and in each cycle
    up to two apart on either side: the frame is released exactly once, by the port that decides last."""
    bench = Bench(dut, seed_of("writer_end_meets_last_copy"))
    bench.random_on = False
    bench.free_heads = [8 * index + 3 for index in range(64)]
    await bench.reset()
    cases = 0
    for kind in ("finish", "flush", "drop"):
        for offset in range(-2, 3):
            await meeting(bench, kind, offset)
            cases += 1
    dut._log.info("%d meetings, each released once, %s", cases, bench.stats)


@cocotb.test()
async def lone_finish_before_writer_end(dut):
    """A lone walker finishes while the writer still writes, so the writer end releases the head page only."""
    bench = Bench(dut, seed_of("lone_finish_before_writer_end"))
    bench.random_on = False
    await bench.reset()
    for round_index, head in enumerate((17, 18, 17)):
        frame = bench.new_frame(head, 1, 1)
        await bench.steps(2)
        bench.grant_request = (head, 2, 0)
        await bench.steps(5)
        lone = bench.walkers[2][1]
        assert lone == 1, f"round {round_index}: the only copy was not lone"
        bench.finish_requests[2] = (head, lone, 0)
        bench.walkers[2] = None
        await bench.steps(6)
        assert head in bench.frames, f"round {round_index}: released before the writer end"
        before = bench.stats["head_only"]
        bench.writer_request = head
        frame.writer_pending = False
        await bench.steps(6)
        assert head not in bench.frames and bench.stats["head_only"] == before + 1, \
            f"round {round_index}: writer end did not release the head page only"


def deposit_random_words(bench, head):
    """Put one random word into every copy of each part at the head's word and mark the readers' word written,
    as any earlier use leaves them."""
    dut = bench.dut
    word = head // LANES
    for part, width in (("u_writer_part", bench.geo.refcount_w + 1), ("u_readers_part", bench.geo.refcount_w + 1)):
        value = bench.rng.getrandbits(width * LANES)
        for copy in range(3):
            getattr(dut, part).g_copy[copy].u_copy.mem[word].value = value
    written = dut.u_readers_part.g_track.written_r
    written.value = int(written.value) | (1 << word)
    return word


@cocotb.test()
async def head_reused_from_random_contents(dut):
    """A head page used by a frame that its writer end releases and then by one that a finish releases, each time
    from random memory contents."""
    bench = Bench(dut, seed_of("head_reused_from_random_contents"))
    bench.random_on = False
    ports = bench.ports
    await bench.reset()
    head = 42
    for round_index in range(6):
        deposit_random_words(bench, head)
        await bench.steps(3)
        assert int(dut.u_readers_part.g_track.written_r.value) >> (head // LANES) & 1, "deposit did not reach the part"
        by_writer = round_index % 2 == 0
        copies = bench.rng.randint(1, ports)
        frame = bench.new_frame(head, copies, 1)
        await bench.steps(2)
        for port in range(copies):
            bench.grant_request = (head, port, 0)
            await bench.step()
        if not by_writer:
            bench.writer_request = head
            frame.writer_pending = False
        await bench.steps(5)
        for port in range(copies):
            bench.finish_requests[port] = (head, bench.walkers[port][1], 0)
            bench.walkers[port] = None
        await bench.steps(copies + 5)
        if by_writer:
            assert head in bench.frames, f"round {round_index}: released before the writer end"
            bench.writer_request = head
            frame.writer_pending = False
            await bench.steps(5)
        assert head not in bench.frames and frame.releases == 1, f"round {round_index}: not released once"
    dut._log.info("six frames on page %d from random contents, %s", head, bench.stats)


@cocotb.test()
async def macro_accesses(dut):
    """Every port busy in most cycles: each macro copy sees at most one read and one write a cycle, the reads
    of its own port and the writes of its part's owner."""
    geo = Geometry()
    bench = Bench(dut, seed_of("macro_accesses"))
    bench.free_heads = list(range(0, geo.pages, geo.pages // 24))
    bench.new_rate = 0.8
    bench.grant_rate = 0.9
    await bench.reset()
    await bench.steps(3000)
    await bench.drain()
    reads, writes = bench.stats["reads"], bench.stats["writes"]
    dut._log.info("reads per copy %s, writes per copy %s over %d cycles",
                  dict(zip(COPY_NAMES, reads)), dict(zip(COPY_NAMES, writes)), bench.cycle)
    assert reads[0] == reads[4] and reads[1] == reads[3] and reads[2] == reads[5], "copies of one port read apart"
    assert writes[0] == writes[1] == writes[2] and writes[3] == writes[4] == writes[5], "copies written apart"
    assert min(reads) > 500, f"ports too idle: {reads}"
