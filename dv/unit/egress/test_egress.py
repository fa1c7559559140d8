# Egress walker unit test

import random
from collections import deque
from pathlib import Path

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge

from sim import build, run

RTL = Path(__file__).resolve().parents[3] / "rtl"
SOURCES = ["dv/unit/egress/egress_waivers.vlt", "rtl/ism_pkg.sv", "rtl/ism_check_enable.sv"] + [
    f"rtl/{path.name}" for path in sorted(RTL.glob("ism_egress*.sv"))
]

# Large build geometry, checked against the port widths at the start of each test
NUM_PORTS = 12
PAGE_W = 15
LEN_W = 14
STREAM_W = 12
PORT_W = 4
CLASS_W = 3
CELL_COUNT_W = 9
NUM_PAGES = 1 << PAGE_W
MAX_FRAME_LEN = (1 << LEN_W) - 1

CELL_BYTES = 64
BEAT_BYTES = 8
BEATS_PER_CELL = CELL_BYTES // BEAT_BYTES
FULL_KEEP = (1 << BEAT_BYTES) - 1
BANK_READ_LATENCY = 3
LINK_READ_LATENCY = 2

WALK_W = CELL_COUNT_W + PAGE_W + LEN_W + STREAM_W + PORT_W + 4 + CELL_COUNT_W + CLASS_W + 2
CUT_W = NUM_PORTS + 2 * NUM_PORTS * CELL_COUNT_W
WRITER_STATE_W = 1 + PAGE_W + CELL_COUNT_W + 1 + CUT_W
# The notice leads with the pages its frame's cuts left uncharged, which the egress unit does not use
NOTICE_W = CELL_COUNT_W + NUM_PORTS * CELL_COUNT_W + PAGE_W + PORT_W + LEN_W + 1 + CUT_W
TX_USER_W = STREAM_W + CLASS_W + 1

PRIO_BEST_EFFORT = 0
PRIO_SCHEDULED = 1
PRIO_FIRST = 2

CLOCK_MHZ = 425
LINE_GBPS = 10
WIRE_OVERHEAD = 20
FIRST_BEAT_TARGET = 20


def pack(fields):
    word = 0
    for value, width in fields:
        assert 0 <= value < (1 << width), (value, width)
        word = (word << width) | value
    return word


def join(values, width=CELL_COUNT_W):
    # Packed array, element 0 in the least significant bits
    word = 0
    for value in reversed(values):
        word = (word << width) | value
    return word


def cells_of(length):
    return (length + CELL_BYTES - 1) // CELL_BYTES


def line_rate_cycles(length):
    # Cycles that one frame and its preamble and gap take on the line
    return (length + WIRE_OVERHEAD) * 8 * CLOCK_MHZ / (LINE_GBPS * 1000)


class CheckError(AssertionError):
    pass


class Frame:
    def __init__(self, number, length, pages, data, rng):
        self.number = number
        self.length = length
        self.cells = cells_of(length)
        self.pages = pages
        self.index_of = {page: index for index, page in enumerate(pages)}
        self.data = data
        self.stream = rng.randrange(1 << STREAM_W)
        self.class_id = rng.randrange(1 << CLASS_W)
        self.scheduled = rng.random() < 0.5
        self.shared = False
        self.lone = True
        self.cut_through = False
        self.src = rng.randrange(NUM_PORTS)
        self.error_cell = None
        self.abort_at = None
        self.cut_at = None
        self.charged = None
        self.ingress = rng.randrange(1 << CELL_COUNT_W)
        self.end_before_grant = False
        self.grant_at_notice = False

        # Walk progress
        self.grant_cycle = None
        self.bound = False
        self.next_data = 0
        self.next_link = 0
        self.next_free = 1
        self.data_return = {}
        self.link_return = {}
        self.walk_done = False
        self.tx_done = False
        self.first_beat_cycle = None
        self.last_beat_cycle = None
        self.beats = []

    @property
    def head(self):
        return self.pages[0]

    @property
    def ended_at(self):
        # Cells sent before an abort, by the writer or by an admission refusal of this copy
        return self.cut_at if self.cut_at is not None else self.abort_at

    @property
    def sent_cells(self):
        return self.ended_at if self.ended_at is not None else self.cells

    @property
    def charged_cells(self):
        # A refused copy stays charged for later cells of its frame, up to the whole frame
        if self.charged is None:
            self.charged = self.cut_at + (self.number * 7) % (self.cells - self.cut_at + 1)
        return self.charged

    @property
    def sent_length(self):
        return self.ended_at * CELL_BYTES if self.ended_at is not None else self.length

    def cell_data(self, index):
        chunk = self.data[index * CELL_BYTES:(index + 1) * CELL_BYTES]
        return int.from_bytes(chunk.ljust(CELL_BYTES, b"\xa5"), "little")


class Writer:
    """Cut-through writer of one frame on its source port."""

    def __init__(self, frame, env, gap_max, lag):
        self.frame = frame
        self.env = env
        self.gap_max = gap_max
        # A refused copy is cut while the writer goes on to the end of the frame
        self.target = frame.abort_at if frame.abort_at is not None else frame.cells
        self.cut_cycle = None
        self.committed = 0
        # Committed count and last-placed flag, shown after the lag
        self.published = deque([(0, 0)] * (lag + 1), maxlen=lag + 1)
        self.state = "writing"
        self.next_commit = env.cycle
        self.hold_after_first = not frame.end_before_grant
        self.notice_cycle = None
        self.drop_cycle = None
        self.other_head = None

    def step(self):
        env = self.env
        frame = self.frame
        waiting = self.hold_after_first and frame.grant_cycle is None and self.committed >= 1
        # Admission cuts a copy at its refused cell, so the cut is shown before any later cell
        # is committed
        if frame.cut_at is not None and self.cut_cycle is None and self.committed >= 1 \
                and (env.rng.random() < 0.1 or self.committed >= frame.cut_at):
            self.cut_cycle = env.cycle
        if self.state == "writing" and env.cycle >= self.next_commit and not waiting:
            if self.committed == self.target:
                # End one cycle after the last commit, or at once for an abort
                self.state = "ended"
                self.notice_cycle = env.cycle + 1 + env.rng.randrange(8)
                if frame.grant_at_notice and frame.grant_cycle is None:
                    # Hold the notice until the grant takes it in the same cycle
                    self.notice_cycle = env.max_cycles * 2
                self.drop_cycle = env.cycle + env.rng.randrange(11)
                if env.rng.random() < 0.5:
                    self.other_head = env.random_foreign_page()
            else:
                index = self.committed
                env.bank[frame.pages[index]] = frame.cell_data(index)
                if index > 0:
                    env.link[frame.pages[index - 1]] = frame.pages[index]
                self.committed += 1
                self.next_commit = env.cycle + 1 + env.rng.randrange(self.gap_max + 1)
        # The last cell is placed before its commit, here one commit ahead
        self.published.append((self.committed, int(self.committed + 1 >= self.target)))

    def cut_word(self, ingress_last):
        # Cut map, cut cells and ingress cells of the walker's port 0, the others random
        rng = self.env.rng
        frame = self.frame
        cut = rng.getrandbits(NUM_PORTS) & ~1
        counts = [rng.randrange(1 << CELL_COUNT_W) for _ in range(NUM_PORTS)]
        ingress = [rng.randrange(1 << CELL_COUNT_W) for _ in range(NUM_PORTS)]
        counts[0] = 0
        ingress[0] = frame.ingress
        if frame.cut_at is not None and self.cut_cycle is not None and self.env.cycle >= self.cut_cycle:
            cut |= 1
            counts[0] = frame.cut_at
        words = [(cut, NUM_PORTS), (join(counts), NUM_PORTS * CELL_COUNT_W), (join(ingress), NUM_PORTS * CELL_COUNT_W)]
        if ingress_last:
            return pack(words)
        return pack([words[2], words[0], words[1]])

    def state_word(self):
        if self.drop_cycle is not None and self.env.cycle >= self.drop_cycle:
            if self.other_head is not None:
                return pack([(1, 1), (self.other_head, PAGE_W), (self.env.rng.randrange(4), CELL_COUNT_W),
                             (self.env.rng.randrange(2), 1), (self.env.rng.getrandbits(CUT_W), CUT_W)])
            return pack([(0, 1), (self.frame.head, PAGE_W), (self.committed, CELL_COUNT_W),
                         (self.env.rng.randrange(2), 1), (0, CUT_W)])
        committed, last_placed = self.published[0]
        return pack([(1, 1), (self.frame.head, PAGE_W), (committed, CELL_COUNT_W), (last_placed, 1),
                     (self.cut_word(True), CUT_W)])

    def notice_word(self):
        frame = self.frame
        length = frame.abort_at * CELL_BYTES if frame.abort_at is not None else frame.length
        if self.cut_cycle is None:
            self.cut_cycle = self.env.cycle
        charged = [self.env.rng.randrange(1 << CELL_COUNT_W) for _ in range(NUM_PORTS)]
        if frame.cut_at is not None:
            charged[0] = frame.charged_cells
        return pack([(join(charged), NUM_PORTS * CELL_COUNT_W), (frame.head, PAGE_W), (frame.src, PORT_W),
                     (length, LEN_W), (int(frame.abort_at is not None), 1), (self.cut_word(False), CUT_W)])


class Env:
    def __init__(self, dut, rng, frames, p_read=0.7, p_link=0.7, p_free=0.7, p_finish=0.7,
                 tready=None, grant_gap=3, writer_gap=40, writer_lag=2, max_cycles=200_000,
                 wait_tx_before_grant=False, beat_hook=None):
        self.dut = dut
        self.rng = rng
        self.frames = frames
        self.p_read = p_read
        self.p_link = p_link
        self.p_free = p_free
        self.p_finish = p_finish
        self.tready = tready if tready is not None else (lambda env: env.rng.random() < 0.6)
        self.grant_gap = grant_gap
        self.writer_gap = writer_gap
        self.writer_lag = writer_lag
        self.max_cycles = max_cycles
        self.wait_tx_before_grant = wait_tx_before_grant
        self.beat_hook = beat_hook

        self.cycle = 0
        self.bank = {}
        self.link = {}
        self.read_returns = {}
        self.link_returns = {}
        self.lone_answers = {}
        self.grant_queue = deque(frames)
        self.walk_frame = None
        self.tx_queue = deque()
        self.writer = None
        self.grant_next = None
        self.gap_left = 0
        self.last_progress = 0
        self.previous_tx = None
        self.live_heads = set()
        self.broken_ends = {"filler": 0, "stored": 0}
        self.returns = 0
        self.cuts = 0
        self.held_balance = 0
        self.held_reports = 0
        self.early_beats = 0

    def random_foreign_page(self):
        while True:
            page = self.rng.randrange(NUM_PAGES)
            if page not in self.live_heads:
                return page

    def fail(self, message):
        raise CheckError(f"cycle {self.cycle}: {message}")

    # Frame start and writer set-up
    def prepare_next(self):
        if self.writer is not None or not self.grant_queue:
            return
        frame = self.grant_queue[0]
        if frame.cut_through:
            self.writer = Writer(frame, self, self.writer_gap, self.writer_lag)
            if frame.end_before_grant:
                self.writer.gap_max = 0

    def frame_grantable(self, frame):
        if self.walk_frame is not None:
            return False
        if self.wait_tx_before_grant and self.tx_queue:
            return False
        if not frame.cut_through:
            return True
        writer = self.writer
        if writer is None or writer.frame is not frame or writer.committed < 1:
            return False
        if frame.grant_at_notice:
            # Move the notice onto the grant cycle
            if writer.state == "ended" and writer.notice_cycle > self.cycle:
                writer.notice_cycle = self.cycle + 1
                return True
            return False
        if frame.end_before_grant:
            return writer.notice_cycle is not None and writer.notice_cycle <= self.cycle
        return True

    def drive(self):
        dut = self.dut
        rng = self.rng

        if self.writer is not None:
            self.writer.step()

        # Data and link responses due this cycle
        data = self.read_returns.pop(self.cycle, None)
        dut.i_read_rvalid.value = int(data is not None)
        dut.i_read_data.value = data if data is not None else rng.getrandbits(CELL_BYTES * 8)
        response = self.link_returns.pop(self.cycle, None)
        dut.i_link_rvalid.value = int(response is not None)
        dut.i_link_next.value = response[0] if response is not None else rng.randrange(NUM_PAGES)
        dut.i_link_uncorrectable.value = int(response[1]) if response is not None else rng.randrange(2)

        # Random readiness
        self.read_ready = int(rng.random() < self.p_read)
        self.link_ready = int(rng.random() < self.p_link)
        self.free_ready = int(rng.random() < self.p_free)
        self.finish_ready = int(rng.random() < self.p_finish)
        self.tx_ready = int(bool(self.tready(self)))
        dut.i_read_ready.value = self.read_ready
        dut.i_link_ready.value = self.link_ready
        dut.i_free_ready.value = self.free_ready
        dut.i_finish_ready.value = self.finish_ready
        dut.i_tx_tready.value = self.tx_ready

        # Writer states: the frame's writer and unrelated traffic on the other ports
        word = 0
        for port in range(NUM_PORTS):
            if self.writer is not None and port == self.writer.frame.src:
                state = self.writer.state_word()
            else:
                state = pack([(rng.randrange(2), 1), (self.random_foreign_page(), PAGE_W),
                              (rng.randrange(1 << CELL_COUNT_W), CELL_COUNT_W), (rng.randrange(2), 1),
                              (rng.getrandbits(CUT_W), CUT_W)])
            word |= state << (port * WRITER_STATE_W)
        dut.i_writer_state.value = word

        # Writer end notice
        notify = self.writer is not None and self.writer.notice_cycle == self.cycle
        dut.i_writer_end_notify.value = int(notify)
        if notify:
            dut.i_writer_end_notice.value = self.writer.notice_word()
        else:
            dut.i_writer_end_notice.value = pack([(rng.getrandbits(NUM_PORTS * CELL_COUNT_W), NUM_PORTS * CELL_COUNT_W),
                                                  (self.random_foreign_page(), PAGE_W),
                                                  (rng.randrange(NUM_PORTS), PORT_W),
                                                  (rng.randrange(1 << LEN_W), LEN_W), (rng.randrange(2), 1),
                                                  (rng.getrandbits(CUT_W), CUT_W)])

        # Grant
        granted = None
        if self.grant_next is not None:
            granted = self.grant_next
            self.grant_next = None
            self.start_walk(granted, notify)
        dut.i_walk_valid.value = int(granted is not None)
        if granted is not None:
            length = granted.length if not granted.bound else rng.randrange(1 << LEN_W)
            if granted.cut_through and not granted.bound:
                length = granted.sent_length
            # A copy cut before its grant carries its charged cells, which the walker must ignore otherwise
            charged = rng.randrange(1 << CELL_COUNT_W)
            if granted.cut_at is not None and not granted.bound:
                charged = granted.charged_cells
            dut.i_walk.value = pack([(granted.head, PAGE_W), (length, LEN_W), (granted.stream, STREAM_W),
                                     (granted.src, PORT_W), (int(granted.cut_through), 1),
                                     (int(granted.shared), 1),
                                     (int(granted.ended_at is not None and not granted.bound), 1),
                                     (int(granted.cut_at is not None and not granted.bound), 1),
                                     (charged, CELL_COUNT_W), (granted.ingress, CELL_COUNT_W), (granted.class_id, CLASS_W),
                                     (int(granted.scheduled), 1), (int(granted.bound), 1)])
        else:
            dut.i_walk.value = rng.getrandbits(WALK_W)

        # Lone answer of a shared copy
        answer = self.lone_answers.pop(self.cycle, None)
        dut.i_lone_valid.value = int(answer is not None)
        dut.i_lone.value = int(answer) if answer is not None else rng.randrange(2)

    def start_walk(self, frame, notify_now):
        frame.grant_cycle = self.cycle
        writer = self.writer
        frame.bound = bool(frame.cut_through and writer is not None and writer.frame is frame
                           and not (writer.notice_cycle is not None and writer.notice_cycle <= self.cycle))
        if frame.abort_at is not None and not frame.bound and writer.notice_cycle != self.cycle and \
                frame.cut_at is None:
            self.fail(f"frame {frame.number}: aborted frame granted after its writer end")
        self.walk_frame = frame
        self.tx_queue.append(frame)
        self.live_heads.add(frame.head)
        if frame.shared:
            self.lone_answers[self.cycle + self.rng.randrange(7)] = frame.lone

    def sample(self):
        dut = self.dut
        frame = self.walk_frame
        progress = False

        self.check_held()

        if int(dut.o_read_valid.value) and self.read_ready:
            self.on_read(int(dut.o_read_page.value), int(dut.o_read_prio.value))
            progress = True
        if int(dut.o_link_valid.value) and self.link_ready:
            self.on_link(int(dut.o_link_page.value), int(dut.o_link_scheduled.value))
            progress = True
        if int(dut.o_free_valid.value) and self.free_ready:
            self.on_free(int(dut.o_free_page.value))
            progress = True
        if int(dut.o_finish_valid.value) and self.finish_ready:
            self.on_finish(int(dut.o_finish_head.value), int(dut.o_finish_aborted.value),
                           int(dut.o_finish_cut.value))
            progress = True

        # Stream stability and beats
        valid = int(dut.o_tx_tvalid.value)
        beat = None
        if valid:
            beat = (int(dut.o_tx_tdata.value), int(dut.o_tx_tkeep.value), int(dut.o_tx_tlast.value),
                    int(dut.o_tx_tuser.value))
        if self.previous_tx is not None:
            if not valid or beat != self.previous_tx:
                self.fail("stream beat changed or dropped under backpressure")
        self.previous_tx = beat if valid and not self.tx_ready else None
        returned = int(dut.o_return_valid.value)
        if valid and self.tx_ready:
            # A copy cut at its finish leaves its charges to the writer end
            expected = int(beat[2] and not getattr(self.tx_queue[0], "owed", False))
            if returned != expected:
                self.fail(f"charge return {returned} with a beat whose tlast is {beat[2]}, expected {expected}")
            if returned:
                self.check_return(self.tx_queue[0], int(dut.o_return.value))
            self.on_beat(*beat)
            progress = True
        elif returned:
            self.fail("charge return without a last beat taken")

        if progress:
            self.last_progress = self.cycle

        # Schedule the next grant one cycle after the walker shows idle
        idle = int(dut.o_idle.value)
        if frame is None and self.walk_frame is None:
            self.prepare_next()
        if idle and self.walk_frame is None and self.grant_queue and self.grant_next is None:
            if self.gap_left > 0:
                self.gap_left -= 1
            elif self.frame_grantable(self.grant_queue[0]):
                self.grant_next = self.grant_queue.popleft()
                self.gap_left = self.rng.randrange(self.grant_gap + 1)
        if self.walk_frame is not None and idle and self.walk_frame.grant_cycle < self.cycle:
            self.fail("walker idle during a walk")

    def check_held(self):
        """A lone walker reports the pages it still holds at its own charge return, and no other."""
        dut = self.dut
        if int(dut.o_held_free.value):
            self.held_balance -= 1
        frame = self.walk_frame
        taken = int(dut.o_tx_tvalid.value) and self.tx_ready and int(dut.o_tx_tlast.value)
        own = bool(taken and int(dut.o_return_valid.value) and frame is not None and self.tx_queue
                   and self.tx_queue[0] is frame)
        expected = 0
        if own and frame.lone and frame.error_cell is None:
            # Pages not yet taken by the allocator before this cycle, the head of a shared frame aside
            expected = frame.sent_cells - frame.next_free + (0 if frame.shared else 1)
        reported = int(dut.o_held_valid.value)
        pages = int(dut.o_held_pages.value) if reported else 0
        if reported and not own:
            sending = self.tx_queue[0].number if self.tx_queue else None
            walking = frame.number if frame is not None else None
            self.fail(f"held pages reported at the return of frame {sending} during the walk of frame {walking}")
        if pages != expected:
            self.fail(f"frame {frame.number}: {pages} held pages reported at its return, expected {expected}")
        if reported:
            self.held_balance += pages
            self.held_reports += 1

    def describe(self):
        parts = []
        frame = self.walk_frame
        if frame is not None:
            parts.append(f"walking frame {frame.number} ({frame.cells} cells, sent {frame.sent_cells}, "
                         f"bound {frame.bound}, shared {frame.shared}, lone {frame.lone}, reads {frame.next_data}, "
                         f"links {frame.next_link}, frees {frame.next_free - 1})")
        if self.tx_queue:
            frame = self.tx_queue[0]
            parts.append(f"sending frame {frame.number} after {len(frame.beats)} beats")
        if self.writer is not None:
            writer = self.writer
            parts.append(f"writer of frame {writer.frame.number} {writer.state}, {writer.committed} committed, "
                         f"notice at {writer.notice_cycle}")
        if self.grant_queue:
            parts.append(f"next grant frame {self.grant_queue[0].number}")
        return "; ".join(parts) or "nothing in flight"

    def committed_now(self, frame):
        if not frame.cut_through or self.writer is None or self.writer.frame is not frame:
            return frame.cells
        return self.writer.committed

    def on_read(self, page, prio):
        frame = self.walk_frame
        if frame is None:
            self.fail(f"data read of page {page:#x} outside a walk")
        index = frame.next_data
        if index >= frame.sent_cells or frame.pages[index] != page:
            self.fail(f"frame {frame.number}: data read of page {page:#x}, expected cell {index}")
        if index >= self.committed_now(frame):
            self.fail(f"frame {frame.number}: data read of cell {index} before it was committed")
        if frame.error_cell is not None and index > frame.error_cell:
            self.fail(f"frame {frame.number}: data read past the broken link")
        expected = PRIO_FIRST if index == 0 else (PRIO_SCHEDULED if frame.scheduled else PRIO_BEST_EFFORT)
        if prio != expected:
            self.fail(f"frame {frame.number}: cell {index} read with priority {prio}, expected {expected}")
        if page not in self.bank:
            self.bank[page] = self.rng.getrandbits(CELL_BYTES * 8)
        due = self.cycle + BANK_READ_LATENCY
        self.read_returns[due] = self.bank[page]
        frame.data_return[index] = due
        frame.next_data += 1

    def on_link(self, page, scheduled):
        frame = self.walk_frame
        if frame is None:
            self.fail(f"link read of page {page:#x} outside a walk")
        index = frame.next_link
        if index + 1 >= frame.sent_cells or frame.pages[index] != page:
            self.fail(f"frame {frame.number}: link read of page {page:#x}, expected cell {index}")
        if index + 1 >= self.committed_now(frame):
            self.fail(f"frame {frame.number}: link read of cell {index} before cell {index + 1} was committed")
        if frame.error_cell is not None and index > frame.error_cell:
            self.fail(f"frame {frame.number}: link read past the broken link")
        if scheduled != int(frame.scheduled):
            self.fail(f"frame {frame.number}: link read with the wrong scheduled flag")
        if page not in self.link:
            self.link[page] = self.rng.randrange(NUM_PAGES)
        broken = frame.error_cell == index
        due = self.cycle + LINK_READ_LATENCY
        next_page = self.rng.randrange(NUM_PAGES) if broken else self.link[page]
        self.link_returns[due] = (next_page, broken)
        if not broken:
            frame.link_return[index] = due
        frame.next_link += 1

    def on_free(self, page):
        frame = self.walk_frame
        if frame is None:
            self.fail(f"free of page {page:#x} outside a walk")
        if not frame.lone:
            self.fail(f"frame {frame.number}: free by a walker that is not lone")
        if page == frame.head:
            if frame.shared:
                self.fail(f"frame {frame.number}: head of a shared frame freed")
            self.check_frees_complete(frame)
            if any(due >= self.cycle for due in frame.data_return.values()):
                self.fail(f"frame {frame.number}: head freed before all data returned")
            self.end_walk(frame)
            return
        index = frame.index_of.get(page)
        if index is None or index != frame.next_free:
            self.fail(f"frame {frame.number}: free of page {page:#x} (cell {index}), expected cell {frame.next_free}")
        if index >= frame.sent_cells:
            self.fail(f"frame {frame.number}: free of cell {index} beyond the frame")
        if frame.error_cell is not None and index >= frame.error_cell:
            self.fail(f"frame {frame.number}: free of cell {index} at or after the broken link")
        if frame.data_return.get(index, self.cycle) >= self.cycle:
            self.fail(f"frame {frame.number}: cell {index} freed before its data returned")
        if index < frame.sent_cells - 1 and frame.link_return.get(index, self.cycle) >= self.cycle:
            self.fail(f"frame {frame.number}: cell {index} freed before its next pointer returned")
        frame.next_free += 1

    def on_finish(self, head, aborted, cut=0):
        frame = self.walk_frame
        if frame is None or not frame.shared:
            self.fail("finish outside a shared walk")
        if head != frame.head:
            self.fail(f"frame {frame.number}: finish with head {head:#x}")
        expected = int(frame.error_cell is not None or frame.ended_at is not None)
        if aborted != expected:
            self.fail(f"frame {frame.number}: finish aborted {aborted}, expected {expected}")
        if cut and not frame.bound:
            self.fail(f"frame {frame.number}: cut at the finish of a copy with no writer")
        frame.owed = bool(cut)
        if cut:
            self.cuts += 1
        if frame.lone:
            self.check_frees_complete(frame)
        elif frame.next_free != 1:
            self.fail(f"frame {frame.number}: frees by a walker that is not lone")
        self.end_walk(frame)

    def check_frees_complete(self, frame):
        if frame.error_cell is None and frame.next_free != frame.sent_cells:
            self.fail(f"frame {frame.number}: walk ended after {frame.next_free - 1} of "
                      f"{frame.sent_cells - 1} frees")
        if frame.error_cell is None and frame.next_data != frame.sent_cells:
            self.fail(f"frame {frame.number}: walk ended after {frame.next_data} data reads")

    def end_walk(self, frame):
        frame.walk_done = True
        self.walk_frame = None
        if self.writer is not None and self.writer.frame is frame:
            if frame.error_cell is None and frame.cut_at is None and self.writer.state != "ended":
                self.fail(f"frame {frame.number}: walk ended while its writer was still active")
            self.writer.retire_pending = True
        self.retire_writer()
        self.prepare_next()

    def retire_writer(self):
        writer = self.writer
        if writer is None or not getattr(writer, "retire_pending", False):
            return
        if writer.state == "ended" and writer.notice_cycle < self.cycle:
            self.writer = None

    def on_beat(self, data, keep, last, user):
        if not self.tx_queue:
            self.fail("stream beat without a granted frame")
        frame = self.tx_queue[0]
        if self.beat_hook is not None:
            self.beat_hook(keep, last)
        if frame.first_beat_cycle is None:
            frame.first_beat_cycle = self.cycle
        # Count beats of a later cell sent before the writer committed the next cell
        cell = len(frame.beats) // BEATS_PER_CELL
        if cell > 0 and self.writer is not None and self.writer.frame is frame and self.writer.committed <= cell + 1:
            self.early_beats += 1
        frame.beats.append((data, keep, last, user))
        if last:
            frame.last_beat_cycle = self.cycle
            self.check_frame(frame)
            frame.tx_done = True
            self.tx_queue.popleft()
            self.live_heads.discard(frame.head)

    def check_return(self, frame, word):
        cells = word >> CELL_COUNT_W & ((1 << CELL_COUNT_W) - 1)
        src = word >> (2 * CELL_COUNT_W) & ((1 << PORT_W) - 1)
        queue = word >> (2 * CELL_COUNT_W + PORT_W)
        got = dict(queue=queue, src=src, ingress=word & ((1 << CELL_COUNT_W) - 1))
        want = dict(queue=frame.class_id, src=frame.src, ingress=frame.ingress)
        if got != want:
            self.fail(f"frame {frame.number}: return {got}, want {want}")
        # A broken chain returns the frame's cells once its length is known, and none before. A cut copy
        # returns the cells it was charged for, which can be more than it sends.
        want_cells = frame.charged_cells if frame.cut_at is not None else frame.sent_cells
        if frame.error_cell is None and cells != want_cells:
            self.fail(f"frame {frame.number}: {cells} cells returned, {want_cells} charged")
        if frame.error_cell is not None and cells not in (0, want_cells):
            self.fail(f"frame {frame.number}: {cells} cells returned after a broken chain")
        self.returns += 1

    def check_frame(self, frame):
        length = frame.sent_length
        expected = []
        for start in range(0, length, BEAT_BYTES):
            count = min(BEAT_BYTES, length - start)
            chunk = int.from_bytes(frame.data[start:start + count], "little")
            expected.append((chunk, (1 << count) - 1))
        writer_abort = frame.ended_at is not None
        name = f"frame {frame.number} ({frame.length} bytes)"
        for number, (data, keep, last, user) in enumerate(frame.beats):
            stream, class_id, abort = user >> (CLASS_W + 1), (user >> 1) & ((1 << CLASS_W) - 1), user & 1
            if stream != frame.stream or class_id != frame.class_id:
                self.fail(f"{name}: beat {number} has tuser stream {stream:#x} class {class_id}")
            final = number == len(frame.beats) - 1
            if abort and not final:
                self.fail(f"{name}: abort on beat {number} before the last")
            if frame.error_cell is not None and final:
                if not abort:
                    self.fail(f"{name}: broken chain ended without abort")
                if len(frame.beats) > BEATS_PER_CELL * (frame.error_cell + 1) + 1:
                    self.fail(f"{name}: {len(frame.beats)} beats after a link broken at cell {frame.error_cell}")
                self.check_broken_end(frame, number, data, keep)
                continue
            if number >= len(expected):
                self.fail(f"{name}: more than {len(expected)} beats")
            chunk, expected_keep = expected[number]
            if final and frame.error_cell is None and number != len(expected) - 1:
                self.fail(f"{name}: tlast on beat {number} of {len(expected)}")
            if keep != expected_keep:
                self.fail(f"{name}: beat {number} tkeep {keep:#x}, expected {expected_keep:#x}")
            mask = (1 << (8 * bin(expected_keep).count("1"))) - 1
            if data & mask != chunk:
                self.fail(f"{name}: beat {number} data {data:#018x}, expected {chunk:#018x}")
            if final and abort != int(writer_abort):
                self.fail(f"{name}: last beat abort {abort}, expected {int(writer_abort)}")

    def check_broken_end(self, frame, number, data, keep):
        """The last beat after a broken link is a beat of a stored cell of the frame or a filler beat."""
        name = f"frame {frame.number} ({frame.length} bytes)"
        if keep != FULL_KEEP:
            self.fail(f"{name}: last beat {number} after a broken link has tkeep {keep:#x}, expected all ones")
        chunk = int.from_bytes(frame.data[number * BEAT_BYTES:(number + 1) * BEAT_BYTES], "little")
        # Allow a beat of a stored cell only if its data returned before the beat was loaded
        cell = number // BEATS_PER_CELL
        returned = frame.data_return.get(cell)
        stored = cell <= frame.error_cell and returned is not None and returned <= self.cycle - 2
        if stored and data == chunk:
            self.broken_ends["stored"] += 1
            return
        if data != 0:
            kind = "beat of a stored cell or a filler" if stored else "filler beat"
            self.fail(f"{name}: last beat {number} after a broken link has data {data:#018x}, expected a {kind} "
                      f"(frame data {chunk:#018x} or zero)")
        self.broken_ends["filler"] += 1

    async def reset(self):
        dut = self.dut
        dut.i_rst_n.value = 0
        for name in ("i_walk_valid", "i_lone_valid", "i_writer_end_notify", "i_read_ready", "i_read_rvalid",
                     "i_link_ready", "i_link_rvalid", "i_free_ready", "i_finish_ready", "i_tx_tready"):
            getattr(dut, name).value = 0
        for _ in range(5):
            await RisingEdge(dut.i_clk)
        dut.i_rst_n.value = 1
        await RisingEdge(dut.i_clk)

    async def run(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.i_clk)
            self.cycle += 1
            self.retire_writer()
            self.drive()
            await ReadOnly()
            self.sample()
            if all(frame.walk_done and frame.tx_done for frame in self.frames):
                break
            if self.cycle > self.max_cycles:
                self.fail(f"watchdog: {sum(f.tx_done for f in self.frames)} of {len(self.frames)} frames "
                          f"after {self.max_cycles} cycles")
            if self.cycle - self.last_progress > 3000:
                self.fail("watchdog: no handshake for 3000 cycles; " + self.describe())

        # Settle and check that nothing more comes out
        for _ in range(20):
            await RisingEdge(dut.i_clk)
            self.cycle += 1
            self.drive()
            await ReadOnly()
            self.check_held()
            for name in ("o_read_valid", "o_link_valid", "o_free_valid", "o_finish_valid", "o_tx_tvalid"):
                if int(getattr(dut, name).value):
                    self.fail(f"{name} high after the last frame")
            # The walker stays busy in the cycle that reports its last held free
            if not int(dut.o_idle.value) and not int(dut.o_held_free.value):
                self.fail("walker not idle after the last frame")
        if self.held_balance != 0:
            self.fail(f"{self.held_balance} held pages reported and never freed")


class FrameMaker:
    def __init__(self, rng):
        self.rng = rng
        self.number = 0
        self.used = set()

    def pages(self, count):
        pages = []
        while len(pages) < count:
            page = self.rng.randrange(NUM_PAGES)
            if page not in self.used:
                self.used.add(page)
                pages.append(page)
        return pages

    def make(self, length, **options):
        rng = self.rng
        frame = Frame(self.number, length, self.pages(cells_of(length)), rng.randbytes(length), rng)
        self.number += 1
        for name, value in options.items():
            setattr(frame, name, value)
        if frame.cut_through:
            frame.shared = True
        if not frame.shared:
            frame.lone = True
        if len(self.used) > NUM_PAGES // 2:
            self.used.clear()
        return frame

    def random_length(self, max_cells=256):
        rng = self.rng
        pick = rng.random()
        if pick < 0.6:
            cells = rng.randint(1, min(4, max_cells))
        elif pick < 0.9:
            cells = rng.randint(1, min(40, max_cells))
        else:
            cells = rng.randint(1, max_cells)
        length = (cells - 1) * CELL_BYTES + rng.randint(1, CELL_BYTES)
        return min(length, MAX_FRAME_LEN)


def seed_memories(env):
    for frame in env.frames:
        if frame.cut_through:
            # Stale contents until the writer commits each cell
            for page in frame.pages:
                env.bank[page] = env.rng.getrandbits(CELL_BYTES * 8)
                env.link[page] = env.rng.randrange(NUM_PAGES)
            continue
        for index in range(frame.cells):
            env.bank[frame.pages[index]] = frame.cell_data(index)
            if index + 1 < frame.cells:
                env.link[frame.pages[index]] = frame.pages[index + 1]


async def start(dut, seed_text, frames, **options):
    widths = {"i_walk": WALK_W, "i_writer_state": WRITER_STATE_W * NUM_PORTS,
              "i_writer_end_notice": NOTICE_W, "o_tx_tuser": TX_USER_W}
    for name, width in widths.items():
        if len(getattr(dut, name)) != width:
            raise CheckError(f"{name} is {len(getattr(dut, name))} bits, the test expects {width}")
    rng = random.Random(f"{seed_text}-{cocotb.RANDOM_SEED}")
    env = Env(dut, rng, frames(FrameMaker(rng)) if callable(frames) else frames, **options)
    seed_memories(env)
    cocotb.start_soon(Clock(dut.i_clk, 2352, unit="ps").start())
    await env.reset()
    dut._log.info("running %d frames", len(env.frames))
    await env.run()
    dut._log.info("all %d frames checked after %d cycles", len(env.frames), env.cycle)
    return env


def random_sharing(maker, frame_options):
    rng = maker.rng
    pick = rng.random()
    if pick < 0.4:
        frame_options.update(shared=False)
    elif pick < 0.7:
        frame_options.update(shared=True, lone=True)
    else:
        frame_options.update(shared=True, lone=False)
    return frame_options


@cocotb.test()
async def store_and_forward(dut):
    """Frames of 1 to 256 cells, unicast and shared, under random backpressure."""

    def frames(maker):
        result = [maker.make(length, **random_sharing(maker, {}))
                  for length in [1, 64, 65, 128, 129, MAX_FRAME_LEN]]
        result += [maker.make(maker.random_length(), **random_sharing(maker, {})) for _ in range(70)]
        return result

    await start(dut, "store_and_forward", frames)


@cocotb.test()
async def cut_through(dut):
    """Cut-through frames with the walker one cell behind a stalling writer, and aborted writers."""

    def frames(maker):
        rng = maker.rng
        result = []
        for number in range(40):
            length = max(CELL_BYTES + 1, maker.random_length(max_cells=64))
            options = dict(cut_through=True, lone=rng.random() < 0.5)
            pick = rng.random()
            if pick < 0.25:
                options.update(abort_at=rng.randint(1, cells_of(length) - 1))
            elif pick < 0.35:
                options.update(end_before_grant=True)
            elif pick < 0.45:
                options.update(end_before_grant=True, grant_at_notice=True)
                if rng.random() < 0.5:
                    options.update(abort_at=rng.randint(1, cells_of(length) - 1))
            elif pick < 0.7:
                # This copy refused by admission while the writer goes on
                options.update(cut_at=rng.randint(1, cells_of(length) - 1))
                if rng.random() < 0.3:
                    options.update(end_before_grant=True)
            result.append(maker.make(length, **options))
            if number % 4 == 3:
                result.append(maker.make(maker.random_length(max_cells=8), **random_sharing(maker, {})))
        return result

    env = await start(dut, "cut_through", frames)
    aborted = sum(frame.abort_at is not None for frame in env.frames)
    cut = sum(frame.cut_at is not None for frame in env.frames)
    bound = sum(frame.bound for frame in env.frames)
    dut._log.info("%d frames were bound at the grant, %d aborted by the writer, %d copies cut by admission, "
                  "%d charge returns, %d copies cut at their finish", bound, aborted, cut, env.returns, env.cuts)
    assert env.returns + env.cuts == len(env.frames)


@cocotb.test()
async def uncorrectable_link(dut):
    """An uncorrectable next pointer ends the frame with tlast and abort."""

    def frames(maker):
        rng = maker.rng
        result = []
        for _ in range(40):
            length = max(CELL_BYTES + 1, maker.random_length(max_cells=24))
            options = random_sharing(maker, {})
            if rng.random() < 0.25:
                options = dict(cut_through=True, lone=rng.random() < 0.5)
            options.update(error_cell=rng.randrange(cells_of(length) - 1))
            result.append(maker.make(length, **options))
            result.append(maker.make(maker.random_length(max_cells=6), **random_sharing(maker, {})))
        return result

    env = await start(dut, "uncorrectable_link", frames)
    dut._log.info("broken chains ended on %d filler beats and %d beats of stored cells",
                  env.broken_ends["filler"], env.broken_ends["stored"])


@cocotb.test()
async def uncorrectable_link_filler(dut):
    """A broken link answered after the stream has sent every stored cell ends the frame on a filler beat."""

    def frames(maker):
        rng = maker.rng
        result = []
        for _ in range(40):
            length = max(CELL_BYTES + 1, maker.random_length(max_cells=12))
            options = random_sharing(maker, {})
            if rng.random() < 0.25:
                options = dict(cut_through=True, lone=rng.random() < 0.5)
            options.update(error_cell=rng.randrange(cells_of(length) - 1))
            result.append(maker.make(length, **options))
            result.append(maker.make(maker.random_length(max_cells=4), **random_sharing(maker, {})))
        return result

    # Answer link reads late and drain the stream fast, so the buffer runs dry before the broken link returns
    env = await start(dut, "uncorrectable_link_filler", frames, p_read=1.0, p_link=0.15,
                      tready=lambda env: env.rng.random() < 0.9, grant_gap=0)
    fillers = env.broken_ends["filler"]
    dut._log.info("broken chains ended on %d filler beats and %d beats of stored cells",
                  fillers, env.broken_ends["stored"])
    if fillers == 0:
        raise CheckError("no broken chain ended on a filler beat")


@cocotb.test()
async def held_return_behind_last_beat(dut):
    """A long frame's last beat waits on tready while two short lone frames follow it."""

    def frames(maker):
        rng = maker.rng
        result = []
        for _ in range(30):
            long_options = dict(shared=rng.random() < 0.3, lone=True, hold_last=True)
            result.append(maker.make(rng.randint(2, 6) * CELL_BYTES - rng.randrange(CELL_BYTES), **long_options))
            for _ in range(2):
                result.append(maker.make(rng.randint(1, CELL_BYTES), shared=rng.random() < 0.3, lone=True))
        return result

    hold = {"frame": None, "since": 0}

    def tready(env):
        # Hold a long frame's last beat until the walk two frames on starts, or 40 cycles at most
        if not env.tx_queue:
            return True
        frame = env.tx_queue[0]
        if not getattr(frame, "hold_last", False) or len(frame.beats) != -(-frame.sent_length // BEAT_BYTES) - 1:
            return True
        if hold["frame"] is not frame:
            hold.update(frame=frame, since=env.cycle)
        later = env.walk_frame
        if later is not None and later.number >= frame.number + 2 and later.grant_cycle < env.cycle - 1:
            return True
        return env.cycle - hold["since"] >= 40

    env = await start(dut, "held_return_behind_last_beat", frames, p_read=1.0, p_link=1.0, p_free=0.3,
                      grant_gap=0, tready=tready)
    dut._log.info("%d held-page reports, all at their own walk's return", env.held_reports)
    if env.held_reports == 0:
        raise CheckError("no lone walker held pages at its return")


@cocotb.test()
async def first_beat_latency(dut):
    """Cycles from the grant to the first beat at an idle port with tready high."""

    def frames(maker):
        return [maker.make(maker.random_length(max_cells=8), **random_sharing(maker, {})) for _ in range(30)]

    env = await start(dut, "first_beat_latency", frames, p_read=1.0, tready=lambda env: True,
                      grant_gap=6, wait_tx_before_grant=True)
    latencies = [frame.first_beat_cycle - frame.grant_cycle for frame in env.frames]
    dut._log.info("grant to first beat: min %d, max %d cycles (target below %d)",
                  min(latencies), max(latencies), FIRST_BEAT_TARGET)
    if max(latencies) >= FIRST_BEAT_TARGET:
        raise CheckError(f"first beat after {max(latencies)} cycles")


@cocotb.test()
async def cut_through_first_beat(dut):
    """A cut-through copy starts its head cell within the first-beat limit while its writer stalls."""

    def frames(maker):
        rng = maker.rng
        result = []
        for _ in range(24):
            length = rng.randint(CELL_BYTES + 1, 6 * CELL_BYTES)
            options = dict(cut_through=True, lone=rng.random() < 0.5)
            pick = rng.random()
            if pick < 0.25:
                options.update(abort_at=rng.randint(1, cells_of(length) - 1))
            elif pick < 0.5:
                options.update(cut_at=rng.randint(1, cells_of(length) - 1))
            result.append(maker.make(length, **options))
        return result

    # The writer commits each later cell up to 120 cycles after the one before
    env = await start(dut, "cut_through_first_beat", frames, p_read=1.0, tready=lambda env: True,
                      grant_gap=6, wait_tx_before_grant=True, writer_gap=120)
    latencies = [frame.first_beat_cycle - frame.grant_cycle for frame in env.frames]
    dut._log.info("grant to first beat of a cut-through copy: min %d, max %d cycles (target below %d)",
                  min(latencies), max(latencies), FIRST_BEAT_TARGET)
    dut._log.info("%d beats of later cells sent ahead of the next cell's commit", env.early_beats)
    if max(latencies) >= FIRST_BEAT_TARGET:
        raise CheckError(f"first beat after {max(latencies)} cycles")
    if env.early_beats == 0:
        raise CheckError("no beat of a later cell left ahead of the next cell's commit")


async def line_rate(dut, length, paced):
    def frames(maker):
        return [maker.make(length, **random_sharing(maker, {})) for _ in range(120)]

    budget = line_rate_cycles(length)
    bucket = {"bytes": float(BEAT_BYTES), "wasted": 0.0, "started": False}
    per_cycle = LINE_GBPS * 1000 / 8 / CLOCK_MHZ
    cap = 2 * CELL_BYTES

    def mac_ready(env):
        # The line drains a small transmit buffer at 10 Gb/s
        bucket["bytes"] += per_cycle
        if bucket["bytes"] > cap:
            if bucket["started"]:
                bucket["wasted"] += bucket["bytes"] - cap
            bucket["bytes"] = cap
        return bucket["bytes"] >= BEAT_BYTES

    options = dict(p_read=1.0, p_link=1.0, p_free=1.0, p_finish=1.0, grant_gap=0)
    if paced:

        def line_beat(keep, last):
            bucket["started"] = True
            bucket["bytes"] -= bin(keep).count("1") + (WIRE_OVERHEAD if last else 0)

        options.update(tready=mac_ready, beat_hook=line_beat)
        await start(dut, f"line_rate_{length}_paced", frames, **options)
        dut._log.info("%d-byte frames at line rate: %.0f bytes of line time lost to the walker",
                      length, bucket["wasted"])
        if bucket["wasted"] > 0:
            raise CheckError(f"line idle for {bucket['wasted']:.0f} bytes waiting for the walker")
    else:
        options["tready"] = lambda env: True
        env = await start(dut, f"line_rate_{length}", frames, **options)
        first = env.frames[0].first_beat_cycle
        last = env.frames[-1].last_beat_cycle
        period = (last - first) / (len(env.frames) - 1)
        dut._log.info("%d-byte frames back to back: %.2f cycles per frame, line rate needs %.2f",
                      length, period, budget)
        if period > budget:
            raise CheckError(f"{period:.2f} cycles per {length}-byte frame against {budget:.2f}")


@cocotb.test()
async def line_rate_64(dut):
    """64-byte frames back to back at full stream rate."""
    await line_rate(dut, 64, paced=False)


@cocotb.test()
async def line_rate_65(dut):
    """65-byte frames back to back at full stream rate."""
    await line_rate(dut, 65, paced=False)


@cocotb.test()
async def line_rate_64_paced(dut):
    """64-byte frames into a 10 Gb/s line with a two-cell transmit buffer."""
    await line_rate(dut, 64, paced=True)


@cocotb.test()
async def line_rate_65_paced(dut):
    """65-byte frames into a 10 Gb/s line with a two-cell transmit buffer."""
    await line_rate(dut, 65, paced=True)


def test_egress():
    print("egress: building the walker and running every case", flush=True)
    image = build("ism_egress", sources=SOURCES, build_dir="build/egress")
    run(image, "test_egress")
