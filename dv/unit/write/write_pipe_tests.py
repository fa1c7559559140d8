# Write pipeline unit tests

import os
import random
from collections import deque
from dataclasses import dataclass, field

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, Timer

CLOCK_NS = 10
CELL_BYTES = 64
CACHE_DEPTH = 8
LINK_QUEUE_DEPTH = 2
SPEED_10G = 4


def clog2(value):
    return max(1, (value - 1).bit_length())


def pack(fields):
    """Pack (value, width) pairs, first pair in the most significant bits."""
    word = 0
    for value, width in fields:
        word = (word << width) | (value & ((1 << width) - 1))
    return word


def unpack(word, names_widths):
    """Split a word into named fields, first name in the most significant bits."""
    out = {}
    for name, width in reversed(names_widths):
        out[name] = word & ((1 << width) - 1)
        word >>= width
    return out


def slice_of(word, item, width):
    return (word >> (item * width)) & ((1 << width) - 1)


@dataclass
class Frame:
    port: int
    number: int
    length: int
    port_map: int
    stream: int
    class_id: int
    color: int
    cut_through: int
    bad_at: int | None
    cells: list = field(default_factory=list)
    pages: list = field(default_factory=list)
    chains_done: int = 0
    outcome: str = ""
    refuse: dict = field(default_factory=dict)
    flush_cut: set = field(default_factory=set)
    admit_cut: set = field(default_factory=set)
    orphan_pages: int = 0
    epoch: int = 0

    def survivors(self, index):
        """Copies still admitted after cell index."""
        return sum(1 << d for d in range(self.port_map.bit_length())
                   if (self.port_map >> d) & 1 and self.refuse.get(d, len(self.cells)) > index)

    @property
    def good_cells(self):
        return self.bad_at if self.bad_at is not None else len(self.cells)

    @property
    def refused_out(self):
        """Cell at which the last copy is refused, before any bad cell, or None."""
        if self.port_map == 0 or self.good_cells == 0 or self.survivors(self.good_cells - 1):
            return None
        return max(self.refuse.values())

    @property
    def kept(self):
        """Cells that get a page."""
        if self.port_map == 0 or self.survivors(0) == 0:
            return 0
        return self.refused_out if self.refused_out is not None else self.good_cells

    @property
    def discarded(self):
        return self.bad_at is not None or self.refused_out is not None

    def admitted(self, dest):
        """Cells charged to a copy, as the admission stand-in reports them."""
        if self.held(dest):
            return self.kept
        return min(self.refuse.get(dest, len(self.cells)), self.good_cells)

    def held(self, dest):
        """A cut-through copy refused after its first cell is charged for the cells stored after it."""
        return dest in self.cut_map() and dest not in self.flush_cut

    def charged_at_refusal(self, dest):
        """A held copy pays for its refused cell only when another copy takes it, so that it is stored."""
        return self.held(dest) and self.cut_map()[dest] < self.kept

    def cut_map(self):
        """Cut-through copies refused after their first cell and before any bad cell."""
        return {d: cell for d, cell in self.refuse.items() if 0 < cell < self.good_cells}


class Bench:
    """Plays ingress ports, allocator, banks, link memory, queue unit and reclaim around the write pipe."""

    def __init__(self, dut, seed, chances=None, max_cycles=60_000):
        self.dut = dut
        self.rng = random.Random(seed)
        self.ports = len(dut.i_cell_valid)
        self.banks = len(dut.i_alloc_available)
        self.index_w = len(dut.i_alloc_index) // self.banks
        self.bank_w = clog2(self.banks)
        self.page_w = self.bank_w + self.index_w
        self.port_w = clog2(self.ports)
        self.level_w = len(dut.i_alloc_level) // self.banks
        self.info_w = len(dut.i_cell_info) // self.ports
        self.user_w = self.info_w - 3 - 7 - 14
        self.class_w = self.user_w - self.ports - 12 - 2 - 1 - 1
        # Writer state: active, head, committed, then the cut map and two counts per destination
        state_w = len(dut.o_writer_state) // self.ports
        self.count_w = (state_w - 1 - self.page_w - self.ports) // (1 + 2 * self.ports)
        self.state_w = state_w
        self.decision = None
        self.flush_cut_share = 0.0
        self.queue_cuts = False
        self.queue_cut_pending = deque()
        self.queue_cut_sent = None
        # Admission's report of a cut it took, which comes no later than the decision that cuts the copy
        self.admit_cut_next = None
        self.requests = [deque() for _ in range(self.ports)]
        self.chances = {
            "write_ready": 0.8,
            "available": 0.9,
            "chain_ready": 0.8,
            "done": 0.6,
            "enqueue_ready": 0.8,
            "end_ready": 0.7,
            "discard_ready": 0.7,
            "refill": 0.5,
        }
        self.chances.update(chances or {})
        self.max_cycles = max_cycles
        self.cycle = 0

        # Epoch of the page audit, flipped at random when the rate is set, and the epochs with an
        # active writer by the writer states of the cycle before
        self.epoch = 0
        self.epoch_flip_rate = 0.0
        self.writer_epochs_before = 0

        # Allocator model: a free pool and a cache per bank
        pages = 1 << self.index_w
        self.pool = [self.rng.sample(range(pages), pages) for _ in range(self.banks)]
        self.cache = [deque() for _ in range(self.banks)]
        self.last_levels = [0] * self.banks

        # Link memory model holding only writes already performed
        self.link = {}
        self.link_queues = [deque() for _ in range(self.banks)]

        # Ingress queues and frame records
        self.port_queue = [deque() for _ in range(self.ports)]
        self.port_frames = [deque() for _ in range(self.ports)]
        self.by_data = {}
        self.frames = []
        self.speeds = [SPEED_10G] * self.ports
        self.writer = [None] * self.ports
        self.expect_enqueue = [deque() for _ in range(self.ports)]
        self.counts = {"admit_returns": 0, "flush_cuts": 0, "held_cells": 0, "queue_cuts": 0, "admit_cuts": 0, "cells": 0, "writes": 0, "chains": 0, "enqueues": 0, "cut_through": 0, "ends": 0,
                       "discards": 0, "stalls": 0, "epoch_flips": 0, "pages_after_flip": 0, "writer_epochs": 0}

    # ------------------------------------------------------------------
    # Stimulus

    def add_frame(self, port, length, port_map=None, cut_through=None, bad_at=None):
        cells_count = (length + CELL_BYTES - 1) // CELL_BYTES
        if port_map is None:
            port_map = self.rng.getrandbits(self.ports) or 1
        if cut_through is None:
            cut_through = self.rng.getrandbits(1)
        frame = Frame(
            port=port,
            number=len(self.frames),
            length=length,
            port_map=port_map,
            stream=self.rng.getrandbits(12),
            class_id=self.rng.getrandbits(self.class_w),
            color=self.rng.randint(0, 2),
            cut_through=cut_through,
            bad_at=bad_at if bad_at is not None and bad_at < cells_count else None,
        )
        ncells = cells_count if frame.bad_at is None else frame.bad_at + 1
        for index in range(ncells):
            last = index == ncells - 1
            bad = frame.bad_at is not None and last
            size = min(CELL_BYTES, length - index * CELL_BYTES)
            user = pack([(frame.port_map, self.ports), (frame.stream, 12), (frame.class_id, self.class_w),
                          (frame.color, 2), (frame.cut_through, 1), (0, 1)])
            info = pack([(index == 0, 1), (last, 1), (bad, 1), (size, 7),
                         (min(length, (index + 1) * CELL_BYTES) if not bad else 0, 14), (user, self.user_w)])
            data = self.rng.getrandbits(CELL_BYTES * 8)
            frame.cells.append((data, info))
            self.port_queue[port].append((frame, index))
            if not bad:
                self.by_data[data] = (frame, index)
        self.frames.append(frame)
        self.port_frames[port].append(frame)
        return frame

    # ------------------------------------------------------------------
    # Cycle

    async def reset(self):
        dut = self.dut
        dut.i_rst_n.value = 0
        cocotb.start_soon(Clock(dut.i_clk, CLOCK_NS, unit="ns").start())
        self.drive_idle()
        for _ in range(4):
            await FallingEdge(dut.i_clk)
        dut.i_rst_n.value = 1

    def drive_idle(self):
        dut = self.dut
        dut.i_settings.value = self.settings_word()
        dut.i_epoch.value = 0
        dut.i_cell_valid.value = 0
        dut.i_cell_data.value = 0
        dut.i_cell_info.value = 0
        dut.i_alloc_available.value = 0
        dut.i_alloc_level.value = 0
        dut.i_alloc_index.value = 0
        dut.i_bank_write_ready.value = 0
        dut.i_bank_write_asleep.value = 0
        dut.i_chain_ready.value = 0
        dut.i_chain_done.value = 0
        dut.i_chain_done_tag.value = 0
        dut.i_enqueue_ready.value = 0
        dut.i_writer_end_ready.value = 0
        dut.i_discard_ready.value = 0
        dut.i_decision_valid.value = 0
        dut.i_decision_copies.value = 0
        dut.i_decision_refused.value = 0
        dut.i_decision_ingress_cells.value = 0
        dut.i_decision_flush_cut.value = 0
        dut.i_flush_cut_valid.value = 0
        dut.i_flush_cut_src.value = 0
        dut.i_flush_cut_dest.value = 0
        dut.i_flush_cut_head.value = 0
        dut.i_flush_cut_lone.value = 0
        dut.i_admit_cut_valid.value = 0
        dut.i_admit_cut_src.value = 0
        dut.i_admit_cut_dest.value = 0
        dut.i_admit_cut_uncharged.value = 0

    def settings_word(self):
        # Settings are packed with the port speeds just above the last 32 bits
        speeds = 0
        for port in reversed(range(self.ports)):
            speeds = (speeds << 3) | self.speeds[port]
        return speeds << (8 + 8 + 16)

    def chance(self, name):
        return self.rng.random() < self.chances[name]

    async def step(self):
        dut = self.dut
        await FallingEdge(dut.i_clk)
        self.cycle += 1
        assert self.cycle < self.max_cycles, f"watchdog: {self.cycle} cycles"
        dut.i_settings.value = self.settings_word()
        if self.epoch_flip_rate and self.rng.random() < self.epoch_flip_rate:
            self.epoch ^= 1
            self.counts["epoch_flips"] += 1
        dut.i_epoch.value = self.epoch

        # Ingress cells
        valid = 0
        data_word = 0
        info_word = 0
        for port in range(self.ports):
            if self.port_queue[port]:
                frame, index = self.port_queue[port][0]
                data, info = frame.cells[index]
                valid |= 1 << port
                data_word |= data << (port * CELL_BYTES * 8)
                info_word |= info << (port * self.info_w)
        dut.i_cell_valid.value = valid
        dut.i_cell_data.value = data_word
        dut.i_cell_info.value = info_word

        # Allocator caches
        available = 0
        levels = 0
        indices = 0
        for bank in range(self.banks):
            if self.pool[bank] and len(self.cache[bank]) < CACHE_DEPTH and self.chance("refill"):
                self.cache[bank].append(self.pool[bank].pop())
            if self.cache[bank] and self.chance("available"):
                available |= 1 << bank
            levels |= len(self.cache[bank]) << (bank * self.level_w)
            indices |= (self.cache[bank][0] if self.cache[bank] else self.rng.getrandbits(self.index_w)) << (
                bank * self.index_w)
        write_ready = sum(int(self.chance("write_ready")) << bank for bank in range(self.banks))
        chain_ready = sum(
            int(len(self.link_queues[bank]) < LINK_QUEUE_DEPTH and self.chance("chain_ready")) << bank
            for bank in range(self.banks))
        dut.i_alloc_available.value = available
        dut.i_alloc_level.value = levels
        dut.i_alloc_index.value = indices
        dut.i_bank_write_ready.value = write_ready
        dut.i_chain_ready.value = chain_ready

        # Link memory retires one queued chain write
        done = None
        busy = [bank for bank in range(self.banks) if self.link_queues[bank]]
        if busy and self.chance("done"):
            done = self.link_queues[self.rng.choice(busy)].popleft()
        dut.i_chain_done.value = int(done is not None)
        dut.i_chain_done_tag.value = done[2] if done else self.rng.getrandbits(self.port_w) % self.ports

        enqueue_ready = self.chance("enqueue_ready")
        end_ready = self.chance("end_ready")
        discard_ready = self.chance("discard_ready")
        dut.i_enqueue_ready.value = int(enqueue_ready)
        dut.i_writer_end_ready.value = int(end_ready)
        dut.i_discard_ready.value = int(discard_ready)

        # Admission stand-in, one cycle after the request: each copy is refused at the cell the frame names
        decision = self.decision or (0, 0, 0, 0, 0)
        dut.i_decision_valid.value = int(self.decision is not None)
        dut.i_decision_copies.value = decision[0]
        dut.i_decision_refused.value = decision[1]
        dut.i_decision_ingress_cells.value = decision[2]
        dut.i_decision_flush_cut.value = decision[3]
        dut.i_decision_held.value = decision[4]
        taken_cut = self.admit_cut_next if self.decision is not None else None
        self.admit_cut_next = None
        dut.i_admit_cut_valid.value = int(taken_cut is not None)
        if taken_cut is not None:
            frame, dest, pages = taken_cut
            dut.i_admit_cut_src.value = frame.port
            dut.i_admit_cut_dest.value = dest
            dut.i_admit_cut_uncharged.value = pages
            self.counts["admit_returns"] += 1

        # Queue unit: one cut a cycle of a copy whose frame is still being written
        cut = None
        if self.queue_cut_pending and self.queue_cut_pending[0][0].pages:
            cut = self.queue_cut_pending.popleft()
        dut.i_flush_cut_valid.value = int(cut is not None)
        if cut is not None:
            frame, dest = cut
            dut.i_flush_cut_src.value = frame.port
            dut.i_flush_cut_dest.value = dest
            dut.i_flush_cut_head.value = frame.pages[0]
            self.counts["queue_cuts"] += 1

        await Timer(1, unit="ns")

        # A cut sent on while its frame is open comes out towards admission a cycle later
        if int(dut.o_admit_flush_cut_valid.value):
            assert self.queue_cut_sent is not None, f"cycle {self.cycle}: cut to admission without a queue cut"
            frame, dest = self.queue_cut_sent
            assert dut.o_admit_flush_cut_src.value.to_unsigned() == frame.port and \
                dut.o_admit_flush_cut_dest.value.to_unsigned() == dest, f"cycle {self.cycle}: cut to admission differs"
            self.counts["admit_cuts"] += 1
        self.queue_cut_sent = cut

        self.decision = None
        if int(dut.o_admit_valid.value):
            self.decision = self.decide(dut.o_admit_port.value.to_unsigned(), int(dut.o_admit_discard.value),
                                        dut.o_admit_port_map.value.to_unsigned())

        self.levels_now = [len(self.cache[bank]) for bank in range(self.banks)]

        # Writer state before this cycle's updates
        states = dut.o_writer_state.value.to_unsigned()
        for port in range(self.ports):
            word = slice_of(states, port, self.state_w)
            self.check_writer_state(port, word >> (self.state_w - 1 - self.page_w - self.count_w), word)
        self.check_writer_epochs(states)

        # Cells taken
        taken = dut.o_cell_ready.value.to_unsigned() & valid
        assert taken & (taken - 1) == 0, f"cycle {self.cycle}: two cells taken"
        for port in range(self.ports):
            if (taken >> port) & 1:
                self.requests[port].append(self.port_queue[port].popleft())
                self.counts["cells"] += 1

        # Data write with allocation
        if int(dut.o_alloc_stall.value):
            self.counts["stalls"] += 1
        if int(dut.o_bank_write_valid.value):
            self.data_write(available, write_ready)
        else:
            assert not int(dut.o_alloc_valid.value), f"cycle {self.cycle}: allocation without write"

        # Chain write
        if int(dut.o_chain_valid.value):
            self.chain_write(chain_ready)

        self.last_levels = self.levels_now

        if done is not None:
            page, target, port, frame = done
            self.link[page] = target
            frame.chains_done += 1

        # Outputs to the queue unit and reclaim
        if int(dut.o_enqueue_valid.value) and enqueue_ready:
            self.enqueue(dut.o_enqueue_frame.value.to_unsigned())
        if int(dut.o_writer_end_valid.value) and end_ready:
            self.writer_end(dut.o_writer_end.value.to_unsigned())
        if int(dut.o_discard_valid.value) and discard_ready:
            self.discard(dut.o_discard.value.to_unsigned())

    # ------------------------------------------------------------------
    # Checks

    def decide(self, port, discard, port_map):
        assert self.requests[port], f"cycle {self.cycle}: admission request from port {port} with no cell taken"
        frame, index = self.requests[port].popleft()
        assert port_map == frame.port_map, f"cycle {self.cycle}: request port map differs"
        assert discard == int(frame.bad_at == index), f"cycle {self.cycle}: request discard differs"
        candidates = frame.port_map if index == 0 else frame.survivors(index - 1)
        refused = 0 if discard else candidates & ~frame.survivors(index)
        taken = 0 if discard else candidates & frame.survivors(index)
        ingress = 0
        for dest in range(self.ports):
            if (candidates >> dest) & 1:
                count = min(frame.refuse.get(dest, len(frame.cells)), index + int(bool((taken >> dest) & 1)))
                ingress |= count << (dest * self.count_w)
        # The queue unit cuts a copy two cells before admission does, as a flush removal would
        if self.queue_cuts and frame.cut_through and index > 0:
            for dest, cell in frame.cut_map().items():
                if cell == index + 2 or (cell <= 2 and index == 1):
                    self.queue_cut_pending.append((frame, dest))

        # A later cell can cut a copy for a flush instead, which the pipe must treat as a refusal
        flush_cut = 0
        if index > 0:
            for dest in range(self.ports):
                if (refused >> dest) & 1 and self.rng.random() < self.flush_cut_share:
                    flush_cut |= 1 << dest
                    frame.flush_cut.add(dest)
            if flush_cut:
                self.counts["flush_cuts"] += 1
                # Admission took the lowest of them, and returned that copy's charges itself, once the queue
                # unit holds the frame and can send a cut
                dest = (flush_cut & -flush_cut).bit_length() - 1
                if self.writer[frame.port] is frame and self.rng.random() < 0.7:
                    frame.admit_cut.add(dest)
                    pages = 0
                    if all(d in frame.admit_cut for d in range(self.ports) if (frame.survivors(0) >> d) & 1):
                        pages = self.rng.randint(1, len(frame.cells))
                        frame.orphan_pages = pages
                    self.admit_cut_next = (frame, dest, pages)

        # A refused cut-through copy is charged for its refused cell and every later one that another
        # copy takes, which are the cells that are stored
        held = 0
        if frame.cut_through and not discard and taken:
            for dest, cell in frame.cut_map().items():
                if cell <= index and dest not in frame.flush_cut:
                    held |= 1 << dest
                    ingress &= ~(((1 << self.count_w) - 1) << (dest * self.count_w))
                    ingress |= (index + 1) << (dest * self.count_w)
            if held:
                self.counts["held_cells"] += 1
        return taken, refused & ~flush_cut, ingress, flush_cut, held

    def page_of(self, bank, index):
        return (bank << self.index_w) | index

    def data_write(self, available, write_ready):
        dut = self.dut
        where = f"cycle {self.cycle}"
        assert int(dut.o_alloc_valid.value), f"{where}: write without allocation"
        bank = dut.o_alloc_bank.value.to_unsigned()
        page = dut.o_bank_write_page.value.to_unsigned()
        assert page >> self.index_w == bank, f"{where}: write page not in the allocated bank"
        assert (available >> bank) & 1 and (write_ready >> bank) & 1, f"{where}: bank {bank} not eligible"
        assert self.cache[bank] and self.cache[bank][0] == page & ((1 << self.index_w) - 1), \
            f"{where}: page is not the cache head"
        # Fullest eligible bank by the cache levels of the cycle before, ties to the lowest number
        eligible = [b for b in range(self.banks) if (available >> b) & 1 and (write_ready >> b) & 1]
        best = max(eligible, key=lambda b: (self.last_levels[b], -b))
        assert bank == best, f"{where}: bank {bank} chosen, expected {best}"
        self.cache[bank].popleft()
        data = dut.o_bank_write_data.value.to_unsigned()
        assert data in self.by_data, f"{where}: unknown data written"
        frame, index = self.by_data.pop(data)
        assert index == len(frame.pages), f"{where}: frame {frame.number} cell {index} out of order"
        assert frame.port_map != 0, f"{where}: cell of a frame with no copy was placed"
        if index == 0:
            frame.epoch = self.epoch
        elif frame.epoch != self.epoch:
            self.counts["pages_after_flip"] += 1
        # The audit takes a first page's epoch from its own register
        got = int(dut.o_alloc_epoch.value)
        assert index == 0 or got == frame.epoch, \
            f"{where}: frame {frame.number} page {index} epoch {got}, head's {frame.epoch}"
        frame.pages.append(page)
        self.counts["writes"] += 1

    def chain_write(self, chain_ready):
        dut = self.dut
        where = f"cycle {self.cycle}"
        page = dut.o_chain_page.value.to_unsigned()
        target = dut.o_chain_next.value.to_unsigned()
        tag = dut.o_chain_tag.value.to_unsigned()
        bank = page >> self.index_w
        assert (chain_ready >> bank) & 1, f"{where}: chain write to bank {bank} without ready"
        assert int(dut.o_bank_write_valid.value), f"{where}: chain write without a data write"
        frames = [f for f in self.port_frames[tag] if f.pages and f.pages[-1] == target]
        assert frames, f"{where}: chain write to a page not just placed for port {tag}"
        frame = frames[-1]
        assert len(frame.pages) >= 2 and frame.pages[-2] == page, f"{where}: chain write from the wrong page"
        self.link_queues[bank].append((page, target, tag, frame))
        self.counts["chains"] += 1

    def eligible(self, frame):
        """Cut-through when asked for, longer than a cell and no destination faster than the source."""
        speed_ok = all(self.speeds[port] <= self.speeds[frame.port]
                       for port in range(self.ports) if (frame.port_map >> port) & 1)
        return int(bool(frame.cut_through and len(frame.cells) > 1 and speed_ok))

    def release(self, frame):
        """Return a finished frame's pages to their banks."""
        for page in frame.pages:
            self.pool[page >> self.index_w].insert(0, page & ((1 << self.index_w) - 1))

    def walk_ok(self, frame, cells):
        """The link memory leads from the head through the first cells pages."""
        for index in range(cells - 1):
            if self.link.get(frame.pages[index]) != frame.pages[index + 1]:
                return False
        return True

    def check_writer_state(self, port, word, whole):
        state = unpack(word, [("active", 1), ("head", self.page_w), ("committed", self.count_w)])
        cuts = unpack(whole, [("cut", self.ports), ("cut_cells", self.ports * self.count_w),
                              ("cut_ingress", self.ports * self.count_w)])
        if not state["active"]:
            return
        frames = [f for f in self.port_frames[port] if f.pages and f.pages[0] == state["head"]]
        assert frames and frames[-1].cut_through and len(frames[-1].cells) > 1, \
            f"cycle {self.cycle}: port {port} writer active on an unknown head"
        frame = frames[-1]
        committed = state["committed"]
        assert committed <= len(frame.pages), f"cycle {self.cycle}: committed {committed} ahead of placed cells"
        assert self.walk_ok(frame, committed), f"cycle {self.cycle}: committed {committed} ahead of chain writes"
        assert committed >= getattr(frame, "committed_seen", 0), f"cycle {self.cycle}: committed went back"
        frame.committed_seen = committed
        cut = frame.cut_map()
        for dest in range(self.ports):
            if (cuts["cut"] >> dest) & 1:
                assert dest in cut, f"cycle {self.cycle}: port {port} shows copy {dest} cut"
                want = {"cut_cells": cut[dest], "cut_ingress": cut[dest] + int(frame.charged_at_refusal(dest))}
                for name in ("cut_cells", "cut_ingress"):
                    value = slice_of(cuts[name], dest, self.count_w)
                    assert value == want[name], f"cycle {self.cycle}: copy {dest} {name} {value}, want {want[name]}"

    def check_writer_epochs(self, states):
        """The epochs with an active writer follow the writer states a cycle late."""
        got = int(self.dut.o_epoch_writer.value)
        assert got == self.writer_epochs_before, \
            f"cycle {self.cycle}: writer epochs {got:02b}, expected {self.writer_epochs_before:02b}"
        expected = 0
        for port in range(self.ports):
            word = slice_of(states, port, self.state_w) >> (self.state_w - 1 - self.page_w - self.count_w)
            state = unpack(word, [("active", 1), ("head", self.page_w), ("committed", self.count_w)])
            if state["active"]:
                frames = [f for f in self.port_frames[port] if f.pages and f.pages[0] == state["head"]]
                expected |= 1 << frames[-1].epoch
        self.writer_epochs_before = expected
        self.counts["writer_epochs"] += int(expected == 3)

    def frame_fields(self, word):
        return unpack(word, [("head", self.page_w), ("length", 14), ("stream", 12), ("class_id", self.class_w),
                             ("color", 2), ("src_port", self.port_w), ("port_map", self.ports),
                             ("cut_through", 1), ("epoch", 1), ("ingress_cells", self.ports * self.count_w)])

    def next_frame(self, port, head):
        """Oldest frame of a port that still owes an output; bad frames before it go to reclaim."""
        for frame in self.port_frames[port]:
            if frame.outcome or frame.kept == 0:
                continue
            if frame.pages and frame.pages[0] == head:
                return frame
            assert frame.discarded and not self.eligible(frame), \
                f"cycle {self.cycle}: frame {frame.number} overtaken"
        return None

    def enqueue(self, word):
        got = self.frame_fields(word)
        where = f"cycle {self.cycle}"
        frame = self.next_frame(got["src_port"], got["head"])
        assert frame is not None, f"{where}: enqueue with no frame due from port {got['src_port']}"
        assert frame.pages and got["head"] == frame.pages[0], f"{where}: frame {frame.number} head differs"
        for name in ("stream", "class_id", "color"):
            assert got[name] == getattr(frame, name), f"{where}: frame {frame.number} {name} differs"
        assert got["epoch"] == frame.epoch, f"{where}: frame {frame.number} epoch {got['epoch']}, head's {frame.epoch}"
        assert got["cut_through"] == self.eligible(frame), \
            f"{where}: frame {frame.number} cut_through {got['cut_through']}, model {self.eligible(frame)}"
        if got["cut_through"]:
            assert self.writer[frame.port] is None, f"{where}: second writer on port {frame.port}"
            assert got["length"] == 0
            assert got["port_map"] == frame.survivors(0), f"{where}: frame {frame.number} copies differ"
            frame.outcome = "cut_through"
            self.writer[frame.port] = frame
            self.counts["cut_through"] += 1
        else:
            assert not frame.discarded, f"{where}: discarded frame {frame.number} enqueued"
            assert len(frame.pages) == len(frame.cells), f"{where}: frame {frame.number} enqueued early"
            survivors = frame.survivors(len(frame.cells) - 1)
            assert got["port_map"] == survivors, f"{where}: frame {frame.number} copies differ"
            for dest in range(self.ports):
                want = len(frame.cells) if (survivors >> dest) & 1 else 0
                value = slice_of(got["ingress_cells"], dest, self.count_w)
                assert value == want, f"{where}: frame {frame.number} copy {dest} ingress cells {value}, want {want}"
            assert got["length"] == frame.length, f"{where}: frame {frame.number} length differs"
            assert self.walk_ok(frame, len(frame.pages)), \
                f"{where}: frame {frame.number} enqueued before its chain writes were done"
            frame.outcome = "enqueued"
            self.release(frame)
        self.counts["enqueues"] += 1

    def writer_end(self, word):
        got = unpack(word, [("uncharged_pages", self.count_w), ("charged_cells", self.ports * self.count_w),
                            ("head", self.page_w), ("src_port", self.port_w), ("length", 14), ("aborted", 1),
                            ("ingress_cells", self.ports * self.count_w), ("cut", self.ports),
                            ("cut_cells", self.ports * self.count_w)])
        where = f"cycle {self.cycle}"
        frame = self.writer[got["src_port"]]
        assert frame is not None and frame.pages[0] == got["head"], f"{where}: writer end for no writer"
        if not frame.discarded:
            assert not got["aborted"] and got["length"] == frame.length, f"{where}: frame {frame.number} end differs"
            assert len(frame.pages) == len(frame.cells)
        else:
            assert got["aborted"] and got["length"] == frame.kept * CELL_BYTES, \
                f"{where}: frame {frame.number} abort differs"
            assert len(frame.pages) == frame.kept
        cut = frame.cut_map()
        copies = frame.survivors(0)
        assert got["cut"] == sum(1 << d for d in cut if (copies >> d) & 1), f"{where}: frame {frame.number} cut map"
        assert got["uncharged_pages"] == frame.orphan_pages, f"{where}: frame {frame.number} uncharged pages"
        for dest in range(self.ports):
            if (copies >> dest) & 1 and dest in frame.admit_cut:
                # Admission returned this copy's charges at its cut, so its writer end returns none
                assert slice_of(got["ingress_cells"], dest, self.count_w) == 0 and \
                    slice_of(got["charged_cells"], dest, self.count_w) == 0, \
                    f"{where}: frame {frame.number} copy {dest} returns charges at its writer end after its cut"
                assert slice_of(got["cut_cells"], dest, self.count_w) == cut[dest]
            elif (copies >> dest) & 1:
                value = slice_of(got["ingress_cells"], dest, self.count_w)
                assert value == frame.admitted(dest), \
                    f"{where}: frame {frame.number} copy {dest} ingress cells {value}, want {frame.admitted(dest)}"
                if dest in cut:
                    assert slice_of(got["cut_cells"], dest, self.count_w) == cut[dest]
                    charged = slice_of(got["charged_cells"], dest, self.count_w)
                    want = frame.kept if frame.held(dest) else cut[dest]
                    assert charged == want, \
                        f"{where}: frame {frame.number} copy {dest} charged {charged} cells, want {want}"
        assert self.walk_ok(frame, len(frame.pages)), f"{where}: writer end before chain writes were done"
        self.writer[got["src_port"]] = None
        frame.outcome = "cut_through_ended"
        self.release(frame)
        self.counts["ends"] += 1

    def discard(self, word):
        got = unpack(word, [("head", self.page_w), ("cells", self.count_w), ("head_only", 1)])
        where = f"cycle {self.cycle}"
        frames = [f for f in self.frames if f.pages and f.pages[0] == got["head"] and not f.outcome]
        assert frames, f"{where}: discard of an unknown head"
        frame = frames[0]
        assert frame.discarded and frame.kept == got["cells"] == len(frame.pages), \
            f"{where}: discard of frame {frame.number} differs"
        assert not self.eligible(frame), f"{where}: cut-through frame {frame.number} discarded"
        assert not got["head_only"]
        frame.outcome = "discarded"
        self.release(frame)
        self.counts["discards"] += 1

    async def run_until_done(self, settle=200):
        while any(self.port_queue) or self.owed():
            await self.step()
        for _ in range(settle):
            await self.step()
        assert not self.owed(), f"frames left without an outcome: {[f.number for f in self.owed()]}"
        for frame in self.frames:
            if frame.kept == 0:
                assert not frame.pages, f"frame {frame.number} should have been dropped"
        self.dut._log.info(f"done after {self.cycle} cycles: {self.counts}")

    def owed(self):
        return [f for f in self.frames if f.kept > 0 and f.outcome in ("", "cut_through")]


def seed_of(default):
    return int(os.environ.get("WRITE_SEED", default))


@cocotb.test()
async def store_and_forward(dut):
    """Store-and-forward frames of 1 to 700 bytes from every port."""
    bench = Bench(dut, seed_of(1))
    await bench.reset()
    for number in range(60 * bench.ports):
        bench.add_frame(number % bench.ports, bench.rng.randint(1, 700), cut_through=0)
    await bench.run_until_done()
    assert bench.counts["enqueues"] == 60 * bench.ports


@cocotb.test()
async def mixed_traffic(dut):
    """Cut-through, empty maps, bad frames and slow partners."""
    bench = Bench(dut, seed_of(2), chances={"done": 0.3, "enqueue_ready": 0.5, "chain_ready": 0.6})
    await bench.reset()
    for number in range(80 * bench.ports):
        port = bench.rng.randrange(bench.ports)
        length = bench.rng.choice([bench.rng.randint(1, 130), bench.rng.randint(1, 1500)])
        kind = bench.rng.random()
        port_map = 0 if kind < 0.08 else None
        bad_at = bench.rng.randint(0, 20) if 0.08 <= kind < 0.2 else None
        bench.add_frame(port, length, port_map=port_map, bad_at=bad_at)
    await bench.run_until_done()
    assert bench.counts["cut_through"] > 0 and bench.counts["discards"] > 0


@cocotb.test()
async def refusals(dut):
    """Copies refused at their first cell and later, in store-and-forward and cut-through frames. A cut-through
    copy refused after its first cell stays charged for the rest of its frame, and its writer end carries that
    count apart from the cells it sends."""
    bench = Bench(dut, seed_of(6), chances={"enqueue_ready": 0.6, "end_ready": 0.5})
    await run_refusals(bench)
    dut._log.info("refusals: %d cells charged to refused copies", bench.counts["held_cells"])
    assert bench.counts["held_cells"] > 0, "no refused copy was charged for a later cell"


@cocotb.test()
async def flush_cuts(dut):
    """Half of the later refusals come as flush cuts, which the pipe must cut like refusals. Admission reports
    most of them as taken, and their writer end returns no charge for those copies."""
    bench = Bench(dut, seed_of(8), chances={"enqueue_ready": 0.6, "end_ready": 0.5})
    bench.flush_cut_share = 0.5
    await run_refusals(bench)
    assert bench.counts["flush_cuts"] > 0, "no flush cut was sent"
    assert bench.counts["admit_returns"] > 0, "admission took no cut, so no writer end left a copy's charges out"


@cocotb.test()
async def queue_cuts(dut):
    """The queue unit cuts copies of cut-through frames whose writer is active, every copy of some frames. Each cut
    goes on to admission, and a writer whose copies are all cut stops placing cells."""
    bench = Bench(dut, seed_of(10), chances={"enqueue_ready": 0.6, "end_ready": 0.5})
    bench.flush_cut_share = 1.0
    bench.queue_cuts = True
    await run_refusals(bench)
    dut._log.info("queue cuts: %d sent, %d passed on to admission", bench.counts["queue_cuts"],
                  bench.counts["admit_cuts"])
    assert bench.counts["queue_cuts"] > 0 and bench.counts["admit_cuts"] > 0, "no queue cut reached admission"


async def run_refusals(bench):
    dut = bench.dut
    await bench.reset()
    rng = bench.rng
    for number in range(60 * bench.ports):
        port = rng.randrange(bench.ports)
        length = rng.choice([rng.randint(1, 130), rng.randint(1, 1500)])
        cells = (length + CELL_BYTES - 1) // CELL_BYTES
        port_map = rng.getrandbits(bench.ports) or 1
        bad_at = rng.randint(1, 20) if rng.random() < 0.1 else None
        frame = bench.add_frame(port, length, port_map=port_map, bad_at=bad_at)
        kind = rng.random()
        dests = [d for d in range(bench.ports) if (port_map >> d) & 1]
        if kind < 0.15:
            # Red frame: every copy refused at the first cell
            frame.refuse = {d: 0 for d in dests}
        elif kind < 0.35:
            # Every copy refused, at the same or at different cells
            frame.refuse = {d: rng.randrange(cells) for d in dests}
        elif kind < 0.7:
            frame.refuse = {d: rng.randrange(cells) for d in dests if rng.random() < 0.5}
    await bench.run_until_done()
    dut._log.info("refusals: %d discards, %d cut-through frames", bench.counts["discards"], bench.counts["cut_through"])
    assert bench.counts["discards"] > 0 and bench.counts["cut_through"] > 0


@cocotb.test()
async def epoch_flips(dut):
    """The epoch flips while frames are written. Every later page and every frame carries the epoch of its
    head page, and the pipe flags each epoch that has an active cut-through writer."""
    bench = Bench(dut, seed_of(12), chances={"enqueue_ready": 0.6, "end_ready": 0.5})
    bench.epoch_flip_rate = 0.02
    await bench.reset()
    for number in range(60 * bench.ports):
        port = bench.rng.randrange(bench.ports)
        length = bench.rng.choice([bench.rng.randint(1, 130), bench.rng.randint(65, 1500)])
        bad_at = bench.rng.randint(1, 20) if bench.rng.random() < 0.1 else None
        bench.add_frame(port, length, bad_at=bad_at)
    await bench.run_until_done()
    dut._log.info("epoch flips: %d flips, %d pages stored after a flip, writers of both epochs in %d cycles",
                  bench.counts["epoch_flips"], bench.counts["pages_after_flip"], bench.counts["writer_epochs"])
    assert bench.counts["pages_after_flip"] > 0 and bench.counts["writer_epochs"] > 0, "no frame spanned a flip"


@cocotb.test()
async def speed_check(dut):
    """Cut-through only toward ports no faster than the source."""
    bench = Bench(dut, seed_of(3))
    bench.speeds = [bench.rng.randint(0, 4) for _ in range(bench.ports)]
    await bench.reset()
    for number in range(40 * bench.ports):
        bench.add_frame(number % bench.ports, bench.rng.randint(65, 600), cut_through=1)
    await bench.run_until_done()


@cocotb.test()
async def bank_stalls(dut):
    """Few eligible banks and a slow link keep the pipe stalling."""
    bench = Bench(dut, seed_of(4), chances={"write_ready": 0.3, "available": 0.5, "chain_ready": 0.4,
                                            "done": 0.2, "refill": 0.2})
    await bench.reset()
    for number in range(30 * bench.ports):
        bench.add_frame(number % bench.ports, bench.rng.randint(1, 400))
    await bench.run_until_done()
    assert bench.counts["stalls"] > 0


@cocotb.test()
async def page_reuse(dut):
    """Short frames that keep reusing a small page pool."""
    bench = Bench(dut, seed_of(5), chances={"refill": 0.7})
    await bench.reset()
    for number in range(150 * bench.ports):
        port = bench.rng.randrange(bench.ports)
        bad_at = bench.rng.randint(1, 4) if bench.rng.random() < 0.1 else None
        bench.add_frame(port, bench.rng.randint(1, 4 * CELL_BYTES), bad_at=bad_at)
    await bench.run_until_done()
