# Admission unit tests

import os
import random
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge

from admit_model import (
    COMMIT_MARGIN,
    DROP_BACKLOG,
    DROP_INGRESS_LIMIT,
    DROP_RED,
    DROP_THRESHOLD,
    SETTING_MAX,
    AdmitModel,
    Cell,
    Charge,
    reset_settings,
    share_target,
)

CLOCK_NS = 10
SETTING_W = 16
CELL_COUNT_W = 9
REASON_W = 3
PROFILE_W = 10
STATUS_LATENCY = 4
# Edges from an uncharged add or free at the ports to the count
UNCHARGED_LATENCY = 2
SETTLE_CYCLES = 24
PAGES = {12: 32768, 6: 8192, 2: 32}


def field(value, item, width):
    return (value >> (item * width)) & ((1 << width) - 1)


def pack(values, width):
    word = 0
    for item, value in enumerate(values):
        word |= (value & ((1 << width) - 1)) << (item * width)
    return word


class Traffic:
    """One frame in progress per ingress port, cells interleaved across ports."""

    def __init__(self, rng, make_frame, load=1.0, ports=None):
        self.rng = rng
        self.make_frame = make_frame
        self.load = load
        self.ports = ports
        self.active = {}

    def next_cell(self, bench):
        if self.rng.random() >= self.load:
            return None
        ports = self.ports if self.ports is not None else range(bench.ports)
        port = self.rng.choice(list(ports))
        frame = self.active.get(port)
        if frame is None:
            frame = self.make_frame(port)
            if frame is None:
                return None
            frame["index"] = 0
            self.active[port] = frame
        index = frame["index"]
        discard = frame.get("discard_at") == index
        last = index == frame["cells"] - 1 or discard
        cell = Cell(
            port=port,
            first=index == 0,
            last=last,
            port_map=frame["port_map"],
            klass=frame["klass"],
            color=frame.get("color", 0),
            cut_through=frame.get("cut", False),
            discard=discard,
        )
        frame["index"] += 1
        if last:
            del self.active[port]
        return cell

    def idle(self):
        return not self.active


class Bench:
    """Drives ism_admit as the write pipeline, walkers, flush and reclaim would, and checks it."""

    def __init__(self, dut):
        self.dut = dut
        self.rng = random.Random(int(os.environ.get("ADMIT_SEED", "1")))
        self.ports = len(dut.o_copies)
        self.queues = len(dut.o_queue_depth) // SETTING_W
        self.classes = self.queues // self.ports
        self.pages = PAGES[self.ports]
        self.port_w = len(dut.i_cell_port)
        self.queue_w = max(1, (self.queues - 1).bit_length())
        self.charge_w = len(dut.i_flush_return)
        self.model = AdmitModel(self.ports, self.classes, self.pages)
        self.settings = reset_settings(self.ports, self.classes, self.pages)
        self.shared_limit = self.settings.shared_size
        self.candidate = list(self.settings.reservation)
        self.backlog = False
        self.cycle_count = 0

        # Environment
        self.walkers = [deque() for _ in range(self.ports)]
        self.return_chance = 0.3
        self.flush_chance = 0.0
        self.cut_chance = 0.0
        self.cuts_sent = 0
        self.cuts_taken = 0
        self.reclaim_chance = 1.0
        self.frames = {}
        self.frame_of_port = {}
        self.next_frame = 0
        self.uncharged_adds = deque()
        self.driven_uncharged = 0
        self.uncharged_line = deque([(None, False, 0)] * UNCHARGED_LATENCY)
        self.allocated = 0
        self.writer_end_pages = 0
        self.check_reserve = True

        # Results
        self.refusals = {}
        self.taken = [0] * self.queues
        self.band_cases = 0
        self.depth_history = deque(maxlen=self.queues + 5)
        self.candidate_pulses = []
        self.candidate_checks = 0

    # Driving
    def charge_word(self, charge):
        cells_w = CELL_COUNT_W
        word = charge.queue
        word = (word << self.port_w) | charge.src_port
        word = (word << cells_w) | charge.cells
        return (word << cells_w) | charge.ingress_cells

    def settings_word(self, settings):
        word = 0
        offset = 0
        word |= pack(settings.reservation, SETTING_W)
        offset += self.queues * SETTING_W
        word |= pack(settings.ingress_limit, SETTING_W) << offset
        offset += self.ports * SETTING_W
        word |= (settings.shared_size & SETTING_MAX) << offset
        offset += SETTING_W
        profiles = []
        for profile in settings.profiles:
            value = (int(profile.scheduled) << 9) | (int(profile.overflow) << 8)
            value |= (profile.green & 0xF) << 4 | (profile.yellow & 0xF)
            profiles.append(value)
        word |= pack(profiles, PROFILE_W) << offset
        return word

    def idle_inputs(self):
        dut = self.dut
        dut.i_cell_valid.value = 0
        dut.i_cell_port.value = 0
        dut.i_cell_first.value = 0
        dut.i_cell_last.value = 0
        dut.i_cell_discard.value = 0
        dut.i_cell_cut_through.value = 0
        dut.i_cell_port_map.value = 0
        dut.i_cell_class.value = 0
        dut.i_cell_color.value = 0
        dut.i_return_valid.value = 0
        dut.i_return.value = 0
        dut.i_flush_return_valid.value = 0
        dut.i_flush_return.value = 0
        dut.i_flush_cut_valid.value = 0
        dut.i_flush_cut_src.value = 0
        dut.i_flush_cut_dest.value = 0
        dut.i_flush_cut_tag.value = 0
        dut.i_flush_cut_lone.value = 0
        for name in ("i_release_count_valid", "i_release_count_pages", "i_discard_valid", "i_discard_ready",
                     "i_discard_pages", "i_held_valid", "i_held_pages", "i_held_free", "i_walker_left_valid",
                     "i_walker_left_pages", "i_reclaim_free_valid", "i_reclaim_free_ready", "i_reclaim_left_valid",
                     "i_reclaim_left_pages", "i_sweep_free_valid", "i_sweep_free_ready", "i_reclaim_busy",
                     "i_release_valid", "i_alloc_stall", "i_writer_end_notify", "i_writer_end_uncharged"):
            getattr(dut, name).value = 0
        # Every walker idle and every bank awake, with the reset reclaim share
        dut.i_walker_idle.value = (1 << self.ports) - 1
        dut.i_bank_awake.value = (1 << len(dut.i_bank_awake)) - 1
        dut.i_reclaim_share.value = 8
        dut.i_backlog.value = 0
        dut.i_settings.value = self.settings_word(self.settings)
        dut.i_shared_limit.value = self.shared_limit
        dut.i_candidate_reservation.value = pack(self.candidate, SETTING_W)
        dut.i_free_count.value = self.pages - self.allocated

    async def reset(self):
        dut = self.dut
        cocotb.start_soon(Clock(dut.i_clk, CLOCK_NS, unit="ns").start())
        self.idle_inputs()
        dut.i_rst_n.value = 0
        for _ in range(3):
            await RisingEdge(dut.i_clk)
        await FallingEdge(dut.i_clk)
        dut.i_rst_n.value = 1
        self.model.reset()
        self.uncharged_line = deque([(None, False, 0)] * UNCHARGED_LATENCY)
        self.active = self.settings.copy()
        self.active_limit = self.shared_limit
        # The ports of the block stay closed for initialization after reset
        for _ in range(SETTLE_CYCLES):
            await self.cycle()

    # One clock edge
    async def cycle(self, cell=None, cut=None):
        dut = self.dut
        decided = self.active
        decided_limit = self.active_limit
        backlog = self.backlog and cell is not None

        # Options of the cell from the state before the edge
        options = {}
        if cell is not None:
            _, options = self.model.options(decided, decided_limit, backlog, cell)
            dut.i_cell_valid.value = 1
            dut.i_cell_port.value = cell.port
            dut.i_cell_first.value = int(cell.first)
            dut.i_cell_last.value = int(cell.last)
            dut.i_cell_discard.value = int(cell.discard)
            dut.i_cell_cut_through.value = int(cell.cut_through)
            dut.i_cell_port_map.value = cell.port_map
            dut.i_cell_class.value = cell.klass
            dut.i_cell_color.value = cell.color
        else:
            dut.i_cell_valid.value = 0
        dut.i_backlog.value = int(self.backlog)

        # Walker finishes and flush
        returns = []
        valid = 0
        words = [0] * self.ports
        for walker, pending in enumerate(self.walkers):
            if pending and self.rng.random() < self.return_chance:
                charge, frame = pending.popleft()
                valid |= 1 << walker
                words[walker] = self.charge_word(charge)
                returns.append(charge)
                self.copy_done(frame)
        dut.i_return_valid.value = valid
        dut.i_return.value = pack(words, self.charge_w)
        flush = None
        busy = [walker for walker, pending in enumerate(self.walkers) if pending]
        if busy and self.rng.random() < self.flush_chance:
            pending = self.walkers[self.rng.choice(busy)]
            index = self.rng.randrange(len(pending))
            charge, frame = pending[index]
            del pending[index]
            flush = charge
            returns.append(charge)
            self.copy_done(frame)
        dut.i_flush_return_valid.value = int(flush is not None)
        dut.i_flush_return.value = self.charge_word(flush) if flush else 0

        # Cut of a cut-through copy, as a flush, a copy-pool drop or a walker's end sends it
        if cut is None and self.rng.random() < self.cut_chance:
            cut = self.random_cut()
        drive_flush_cut(dut, cut)
        cuts = [cut] if cut is not None else []
        self.cuts_sent += len(cuts)

        # Uncharged pages as release counts, one a cycle, and frees by reclaim, which the model
        # counts UNCHARGED_LATENCY edges later as the unit does
        add = self.uncharged_adds.popleft() if self.uncharged_adds else None
        dut.i_release_count_valid.value = int(add is not None)
        dut.i_release_count_pages.value = add or 0
        if add:
            self.driven_uncharged += add
        dut.i_reclaim_busy.value = int(self.driven_uncharged > 0)
        free = self.driven_uncharged > 0 and self.rng.random() < self.reclaim_chance
        dut.i_reclaim_free_valid.value = int(free)
        dut.i_reclaim_free_ready.value = int(free)
        if free:
            self.driven_uncharged -= 1
            self.allocated -= 1

        # The writer end of a frame left with no paying copy takes its pages out of the count
        end_pages = 0
        if self.model.writer_ends and self.model.writer_ends[0][0] <= self.model.edges:
            end_pages = self.model.writer_ends.popleft()[1]
            self.writer_end_pages += end_pages
        dut.i_writer_end_notify.value = int(end_pages > 0)
        dut.i_writer_end_uncharged.value = end_pages
        self.uncharged_line.append((add, free, end_pages))
        add, free, end_pages = self.uncharged_line.popleft()
        free_count = self.pages - self.allocated
        dut.i_free_count.value = free_count
        latest = self.settings.copy()
        dut.i_settings.value = self.settings_word(latest)
        dut.i_shared_limit.value = self.shared_limit
        dut.i_candidate_reservation.value = pack(self.candidate, SETTING_W)

        await RisingEdge(dut.i_clk)
        await FallingEdge(dut.i_clk)
        self.cycle_count += 1

        # Decision
        assert int(dut.o_decision_valid.value) == int(cell is not None), f"cycle {self.cycle_count}: decision valid"
        copies = int(dut.o_copies.value)
        refused = int(dut.o_refused.value)
        reasons = int(dut.o_refused_reason.value)
        reported = int(dut.o_ingress_cells.value)
        chosen = {}
        for copy, allowed in options.items():
            taken = bool(copies >> copy & 1)
            was_refused = bool(refused >> copy & 1)
            reason = field(reasons, copy, REASON_W) if was_refused else None
            if cell.discard:
                assert not taken and not was_refused, f"cycle {self.cycle_count}: discard cell decided"
            else:
                assert taken != was_refused, f"cycle {self.cycle_count}: copy {copy} taken {taken} refused {was_refused}"
            outcome = (taken, reason)
            assert outcome in allowed, (
                f"cycle {self.cycle_count}: copy {copy} of {cell} gave {outcome}, model allows {allowed}"
            )
            if len(allowed) > 1:
                self.band_cases += 1
            chosen[copy] = taken
            if was_refused:
                self.refusals[reason] = self.refusals.get(reason, 0) + 1
        others = ~sum(1 << copy for copy in options) & ((1 << self.ports) - 1)
        assert copies & others == 0 and refused & others == 0, f"cycle {self.cycle_count}: decision for a dead copy"

        drive_flush_cut(dut, None)
        ended, refunded, expected_cells, cut_copies = self.model.step(
            decided, latest, decided_limit, backlog, cell, chosen, self.model_returns(returns), add, free, cuts,
            end_pages
        )
        for copy in range(self.ports):
            want = expected_cells.get(copy, 0)
            got = field(reported, copy, CELL_COUNT_W)
            assert got == want, f"cycle {self.cycle_count}: copy {copy} ingress cells {got}, model {want}"
        want_cut = sum(1 << copy for copy in cut_copies)
        got_cut = int(dut.o_flush_cut.value)
        assert got_cut == want_cut, f"cycle {self.cycle_count}: cut copies {got_cut:b}, model {want_cut:b}"
        want_held = sum(1 << copy for copy in self.model.held_now)
        got_held = int(dut.o_held.value)
        assert got_held == want_held, f"cycle {self.cycle_count}: held copies {got_held:b}, model {want_held:b}"
        self.cuts_taken += len(cut_copies)
        if cell is not None:
            self.track_frame(cell, chosen, self.model.stored, ended, refunded)

        self.check_status(free_count, latest)
        self.active = latest
        self.active_limit = self.shared_limit

    def random_cut(self):
        """A cut of a queued copy of a cut-through frame that is still being written."""
        frames = [(src, frame) for src, frame in self.model.frames.items() if frame.cut_through]
        if not frames:
            return None
        src, frame = self.rng.choice(frames)
        queued = sorted((set(frame.copies) | set(frame.held)) - frame.returned)
        if not queued:
            return None
        return src, self.rng.choice(queued), frame.tag

    def model_returns(self, returns):
        return [Charge(charge.queue, charge.src_port, charge.cells, charge.ingress_cells) for charge in returns]

    # Frames and pages of the environment
    def track_frame(self, cell, chosen, stored, ended, refunded):
        if cell.first:
            frame = {"pages": 0, "alive": set(chosen), "walking": 0, "ended": False}
            self.frames[self.next_frame] = frame
            self.frame_of_port[cell.port] = self.next_frame
            self.next_frame += 1
        key = self.frame_of_port[cell.port]
        frame = self.frames[key]
        if stored:
            frame["pages"] += 1
            self.allocated += 1
        for copy, taken in chosen.items():
            if taken:
                self.taken[self.model.queue_of(copy, cell.klass)] += 1
        for copy, charge in ended:
            frame["alive"].discard(copy)
            frame["walking"] += 1
            self.walkers[copy].append((charge, key))
        for copy, _ in refunded:
            frame["alive"].discard(copy)
        if cell.last:
            frame["ended"] = True
        self.maybe_release(key)

    def copy_done(self, key):
        self.frames[key]["walking"] -= 1
        self.maybe_release(key)

    def maybe_release(self, key):
        frame = self.frames[key]
        if frame["walking"] == 0 and (frame["ended"] or not frame["alive"]) and not frame.get("released"):
            frame["released"] = True
            if frame["pages"]:
                self.uncharged_adds.append(frame["pages"])
        if frame.get("released") and frame["ended"] and frame["walking"] == 0:
            del self.frames[key]

    # Accounts and status
    def check_status(self, free_count, latest):
        dut = self.dut
        model = self.model
        depth = int(dut.o_queue_depth.value)
        for queue in range(self.queues):
            got = field(depth, queue, SETTING_W)
            assert got == model.depth[queue], f"cycle {self.cycle_count}: queue {queue} depth {got}, model {model.depth[queue]}"
        shared = int(dut.o_ingress_shared.value)
        for port in range(self.ports):
            got = field(shared, port, SETTING_W)
            want = min(model.ingress[port], SETTING_MAX)
            assert got == want, f"cycle {self.cycle_count}: port {port} ingress shared {got}, model {want}"
        assert int(dut.o_uncharged.value) == model.uncharged, f"cycle {self.cycle_count}: uncharged"
        want_use = min(model.use_history[-1 - STATUS_LATENCY], SETTING_MAX)
        assert int(dut.o_shared_use.value) == want_use, (
            f"cycle {self.cycle_count}: shared use {int(dut.o_shared_use.value)}, model {want_use}"
        )
        want_reserved = min(model.reserved_history[-1 - STATUS_LATENCY], SETTING_MAX)
        assert int(dut.o_reserved_use.value) == want_reserved, f"cycle {self.cycle_count}: reserved use"

        # Best effort never holds a reserved page
        if self.check_reserve:
            unused = model.unused_reserved(latest)
            assert free_count + model.uncharged >= unused, (
                f"cycle {self.cycle_count}: {free_count} free and {model.uncharged} uncharged pages under {unused} reserved"
            )

        # Candidate use against the range its scan could have seen
        self.depth_history.append((tuple(model.depth), model.uncharged, tuple(self.candidate)))
        if int(dut.o_candidate_valid.value):
            self.candidate_pulses.append(self.cycle_count)
            self.check_candidate(int(dut.o_candidate_use.value))

    def check_candidate(self, got):
        history = list(self.depth_history)
        if len(history) < self.queues + 4 or len({entry[2] for entry in history}) != 1:
            return
        low = high = 0
        for queue in range(self.queues):
            terms = [max(entry[0][queue] - entry[2][queue], 0) for entry in history]
            low += min(terms)
            high += max(terms)
        low += min(entry[1] for entry in history)
        high += max(entry[1] for entry in history)
        assert min(low, SETTING_MAX) <= got <= min(high, SETTING_MAX), (
            f"cycle {self.cycle_count}: candidate use {got} outside {low} to {high}"
        )
        self.candidate_checks += 1

    # Helpers for tests
    async def run(self, traffic, cycles):
        for _ in range(cycles):
            await self.cycle(traffic.next_cell(self) if traffic else None)

    async def finish_frames(self, traffic, limit=20000):
        load = traffic.load
        traffic.load = 1.0
        spins = 0
        while not traffic.idle():
            port = next(iter(traffic.active))
            saved = traffic.ports
            traffic.ports = [port]
            await self.cycle(traffic.next_cell(self))
            traffic.ports = saved
            spins += 1
            assert spins < limit, "frames never finished"
        traffic.load = load

    async def drain(self, limit=40000):
        """End all traffic, return every charge and free every page, then expect empty accounts."""
        self.return_chance = 1.0
        self.reclaim_chance = 1.0
        spins = 0
        while any(self.walkers) or self.uncharged_adds or self.driven_uncharged or self.frames or self.model.writer_ends:
            await self.cycle()
            spins += 1
            assert spins < limit, f"drain stuck: frames {self.frames}"
        for _ in range(STATUS_LATENCY + 4):
            await self.cycle()
        model = self.model
        assert all(depth == 0 for depth in model.depth), "queue depth left after drain"
        assert all(count == 0 for count in model.ingress), "ingress shared left after drain"
        assert model.uncharged == 0 and self.allocated == 0, "pages left after drain"
        assert int(self.dut.o_shared_use.value) == 0 and int(self.dut.o_reserved_use.value) == 0
        self.dut._log.info("drained: every charge returned once, accounts at zero")

    def commit(self, settings):
        """Apply settings as the register file would, checking the commit rule first."""
        total = sum(settings.reservation) + settings.shared_size + COMMIT_MARGIN
        assert total <= self.pages, "commit check would refuse these settings"
        self.settings = settings
        self.shared_limit = settings.shared_size

    def report(self, name):
        names = {DROP_THRESHOLD: "threshold", DROP_INGRESS_LIMIT: "ingress", DROP_BACKLOG: "backlog", DROP_RED: "red"}
        counts = ", ".join(f"{names[reason]} {count}" for reason, count in sorted(self.refusals.items()))
        self.dut._log.info(
            f"{name}: {self.cycle_count} cycles, {sum(self.taken)} copy cells taken, refusals: {counts or 'none'}, "
            f"{self.band_cases} copy decisions inside the shared-use band, "
            f"{self.cuts_sent} cuts sent and {self.cuts_taken} taken at a cell, "
            f"{self.model.cut_returns} returned at the cut, {self.model.cut_orphans} leaving their frame unpaid"
        )


def unicast(bench, port_map, klass, cells=1, color=0):
    def make(port):
        return {"cells": cells, "port_map": port_map, "klass": klass, "color": color}

    return make


def best_effort_class(bench):
    return 0


def scheduled_class(bench):
    return bench.classes - 1


@cocotb.test()
async def fair_share(dut):
    """N congested best-effort queues settle near alpha S / (1 + N alpha)."""
    bench = Bench(dut)
    await bench.reset()
    cases = [(0, 1), (-1, 1), (2, 1), (0, 2), (0, 4), (0, 8), (-2, 4), (1, 2)]
    cases = [(shift, count) for shift, count in cases if count <= bench.ports]
    shared_size = 2048
    for shift, congested in cases:
        settings = bench.settings.copy()
        settings.shared_size = shared_size
        for profile in settings.profiles:
            profile.green = shift
        bench.commit(settings)
        klass = best_effort_class(bench)
        queues = [bench.model.queue_of(port, klass) for port in range(congested)]
        bench.return_chance = 0.25 / congested

        def make(port):
            return {"cells": 1, "port_map": 1 << bench.rng.randrange(congested), "klass": klass}

        traffic = Traffic(bench.rng, make)
        target = share_target(shift, congested, shared_size)
        await bench.run(traffic, int(target * congested * 1.6) + 1500)
        total = [0] * congested
        window = 4000
        for _ in range(window):
            await bench.cycle(traffic.next_cell(bench))
            for index, queue in enumerate(queues):
                total[index] += bench.model.depth[queue]
        for index, queue in enumerate(queues):
            average = total[index] / window
            error = (average - target) / target
            dut._log.info(f"fair share: shift {shift}, {congested} queues, queue {queue} average {average:.1f}, "
                          f"target {target:.1f}, error {100 * error:+.2f}%")
            assert abs(error) <= 0.02, f"queue {queue} settled at {average:.1f} against {target:.1f}"
        await bench.drain()
    bench.report("fair_share")


@cocotb.test()
async def scheduled_reservation(dut):
    """Scheduled queues take every cell within R, and above R only with overflow."""
    bench = Bench(dut)
    await bench.reset()
    klass = scheduled_class(bench)
    for overflow in (False, True):
        settings = bench.settings.copy()
        settings.shared_size = 256
        settings.profiles[klass].overflow = overflow
        settings.reservation[bench.model.queue_of(1, klass)] = 40
        settings.reservation[bench.model.queue_of(2, klass)] = 8
        bench.commit(settings)
        bench.return_chance = 0.0
        traffic = Traffic(bench.rng, unicast(bench, 0b110, klass, cells=4), ports=[0, 3])
        await bench.run(traffic, 400)
        await bench.finish_frames(traffic)
        wide = bench.model.depth[bench.model.queue_of(1, klass)]
        narrow = bench.model.depth[bench.model.queue_of(2, klass)]
        dut._log.info(f"scheduled: overflow {overflow}, depths {wide} and {narrow} for reservations 40 and 8")
        if overflow:
            assert wide > 40 and narrow > 8, "overflow class stayed within its reservation"
        else:
            assert wide == 40 and narrow == 8, "class without overflow left its reservation"
        await bench.drain()
    bench.report("scheduled_reservation")


@cocotb.test()
async def ingress_limit(dut):
    """The ingress limit refuses shared cells only, never reserved ones."""
    bench = Bench(dut)
    await bench.reset()
    scheduled = scheduled_class(bench)
    settings = bench.settings.copy()
    settings.shared_size = 1024
    settings.ingress_limit[0] = 20
    settings.reservation[bench.model.queue_of(1, scheduled)] = 60
    bench.commit(settings)
    bench.return_chance = 0.02

    def make(port):
        if bench.rng.random() < 0.5:
            return {"cells": 3, "port_map": 0b10, "klass": scheduled}
        return {"cells": 3, "port_map": 0b1100, "klass": 0}

    traffic = Traffic(bench.rng, make, ports=[0])
    await bench.run(traffic, 1500)
    await bench.finish_frames(traffic)
    assert bench.refusals.get(DROP_INGRESS_LIMIT, 0) > 0, "ingress limit never refused"
    bench.report("ingress_limit")
    await bench.drain()


@cocotb.test()
async def colors_and_backlog(dut):
    """Red frames are refused at their first cell, yellow cells meet a lower threshold, and the backlog
    refuses best-effort copies of frames that start while it is high."""
    bench = Bench(dut)
    await bench.reset()
    scheduled = scheduled_class(bench)
    settings = bench.settings.copy()
    settings.shared_size = 512
    settings.reservation[bench.model.queue_of(2, scheduled)] = 64
    for profile in settings.profiles:
        profile.green = 0
        profile.yellow = -2
    bench.commit(settings)
    bench.return_chance = 0.1

    def make(port):
        klass = bench.rng.choice([0, scheduled])
        return {
            "cells": bench.rng.randint(1, 4),
            "port_map": bench.rng.randint(1, 7) if klass == 0 else 0b100,
            "klass": klass,
            "color": bench.rng.choice([0, 1, 1, 2, 3]),
        }

    traffic = Traffic(bench.rng, make)
    for step in range(6):
        bench.backlog = step % 2 == 1
        await bench.run(traffic, 500)
    bench.backlog = False
    await bench.finish_frames(traffic)
    for reason in (DROP_RED, DROP_BACKLOG, DROP_THRESHOLD):
        assert bench.refusals.get(reason, 0) > 0, f"reason {reason} never seen"
    bench.report("colors_and_backlog")
    await bench.drain()


@cocotb.test()
async def multicast_refusals(dut):
    """Copies of multicast frames are refused at different cells, store-and-forward and cut-through,
    with discards returning the charges once."""
    bench = Bench(dut)
    await bench.reset()
    settings = bench.settings.copy()
    settings.shared_size = 600
    for klass, profile in enumerate(settings.profiles):
        profile.green = [-1, 0, 1, 2][klass % 4]
    bench.commit(settings)
    bench.return_chance = 0.05
    bench.cut_chance = 0.02
    full = (1 << bench.ports) - 1

    def make(port):
        cells = bench.rng.randint(2, 12)
        frame = {
            "cells": cells,
            "port_map": bench.rng.randint(1, full),
            "klass": bench.rng.randrange(bench.classes - 2),
            "cut": bench.rng.random() < 0.4,
        }
        if bench.rng.random() < 0.2:
            frame["discard_at"] = bench.rng.randrange(cells)
        return frame

    traffic = Traffic(bench.rng, make)
    await bench.run(traffic, 4000)
    await bench.finish_frames(traffic)
    assert bench.cuts_taken > 0, "no cut took effect"
    bench.report("multicast_refusals")
    await bench.drain()


@cocotb.test()
async def walker_returns_together(dut):
    """Every walker returns in the same cycle, with the flush return alongside."""
    bench = Bench(dut)
    await bench.reset()
    settings = bench.settings.copy()
    settings.shared_size = 4000 if bench.pages > 8000 else 2000
    bench.commit(settings)
    bench.return_chance = 0.0
    full = (1 << bench.ports) - 1
    traffic = Traffic(bench.rng, lambda port: {"cells": bench.rng.randint(1, 6), "port_map": full, "klass": 1})
    await bench.run(traffic, 300)
    await bench.finish_frames(traffic)
    assert all(len(pending) >= 3 for pending in bench.walkers), "walkers not loaded"
    bench.return_chance = 1.0
    bench.flush_chance = 1.0
    await bench.run(None, 3)
    bench.report("walker_returns_together")
    await bench.drain()


@cocotb.test()
async def settings_under_traffic(dut):
    """Reservations raised and lowered and the shared size lowered under traffic, as commits do."""
    bench = Bench(dut)
    await bench.reset()
    scheduled = [bench.classes - 2, bench.classes - 1]
    bench.return_chance = 0.08
    bench.flush_chance = 0.02
    bench.cut_chance = 0.01
    full = (1 << bench.ports) - 1

    def make(port):
        klass = bench.rng.randrange(bench.classes)
        return {
            "cells": bench.rng.randint(1, 8),
            "port_map": bench.rng.randint(1, full),
            "klass": klass,
            "cut": bench.rng.random() < 0.3,
            "color": bench.rng.choice([0, 0, 1]),
        }

    traffic = Traffic(bench.rng, make)
    pending = None
    for step in range(24):
        if pending is None:
            settings = bench.settings.copy()
            for queue in range(bench.queues):
                settings.reservation[queue] = 0
                if queue % bench.classes in scheduled and bench.rng.random() < 0.5:
                    settings.reservation[queue] = bench.rng.choice([0, 4, 16, 40, 100])
            room = bench.pages - COMMIT_MARGIN - sum(settings.reservation)
            settings.shared_size = bench.rng.randint(min(room // 8, 1000), min(room, 3000))
            if settings.shared_size < bench.settings.shared_size:
                pending = settings
                bench.shared_limit = settings.shared_size
            else:
                bench.commit(settings)
        if pending is not None:
            candidate = bench.model.shared_use(pending)
            if candidate <= pending.shared_size:
                bench.commit(pending)
                pending = None
        await bench.run(traffic, 250)
    if pending is not None:
        bench.commit(pending)
    await bench.finish_frames(traffic)
    bench.report("settings_under_traffic")
    await bench.drain()


@cocotb.test()
async def candidate_use(dut):
    """The scan of shared use under a pending commit's reservations, still and under traffic."""
    bench = Bench(dut)
    await bench.reset()
    scheduled = bench.classes - 1
    settings = bench.settings.copy()
    settings.shared_size = 1500
    bench.commit(settings)
    bench.candidate = [0] * bench.queues
    for port in range(bench.ports):
        bench.candidate[bench.model.queue_of(port, scheduled)] = 5 * (port + 1)
    bench.return_chance = 0.0
    traffic = Traffic(bench.rng, lambda port: {"cells": 2, "port_map": bench.rng.randint(1, 7), "klass": scheduled})
    await bench.run(traffic, 300)
    await bench.finish_frames(traffic)
    await bench.run(None, 3 * bench.queues)
    still = bench.model.shared_use(bench.settings.copy()) - bench.model.uncharged
    expected = sum(max(depth - reserve, 0) for depth, reserve in zip(bench.model.depth, bench.candidate))
    got = int(dut.o_candidate_use.value)
    dut._log.info(f"candidate use {got}, expected {expected}, shared use under the active reservations {still}")
    assert got == expected + bench.model.uncharged
    gaps = {b - a for a, b in zip(bench.candidate_pulses, bench.candidate_pulses[1:])}
    assert gaps == {bench.queues}, f"scan pulses {gaps} apart"
    bench.return_chance = 0.2
    await bench.run(traffic, 1500)
    await bench.finish_frames(traffic)
    assert bench.candidate_checks > 10
    bench.report("candidate_use")
    await bench.drain()


@cocotb.test()
async def random_traffic(dut):
    """Random frames, settings and returns from a random start state."""
    bench = Bench(dut)
    await bench.reset()
    cycles = int(os.environ.get("ADMIT_CYCLES", "6000"))
    scheduled = {bench.classes - 2, bench.classes - 1}
    settings = bench.settings.copy()
    for klass, profile in enumerate(settings.profiles):
        profile.green = bench.rng.randint(-6, 3)
        profile.yellow = bench.rng.randint(-6, profile.green)
        profile.overflow = klass in scheduled and bench.rng.random() < 0.5
    for queue in range(bench.queues):
        if queue % bench.classes in scheduled:
            settings.reservation[queue] = bench.rng.choice([0, 8, 30])
    for port in range(bench.ports):
        settings.ingress_limit[port] = bench.rng.choice([40, 200, bench.pages])
    room = bench.pages - COMMIT_MARGIN - sum(settings.reservation)
    settings.shared_size = min(room, bench.rng.randint(300, 2000))
    bench.commit(settings)
    bench.return_chance = 0.1
    bench.flush_chance = 0.03
    bench.cut_chance = 0.02
    bench.reclaim_chance = 0.7
    full = (1 << bench.ports) - 1

    def make(port):
        cells = bench.rng.randint(1, 10)
        frame = {
            "cells": cells,
            "port_map": bench.rng.choice([1 << bench.rng.randrange(bench.ports), bench.rng.randint(1, full)]),
            "klass": bench.rng.randrange(bench.classes),
            "color": bench.rng.choice([0, 0, 0, 1, 1, 2]),
            "cut": bench.rng.random() < 0.3,
        }
        if bench.rng.random() < 0.1:
            frame["discard_at"] = bench.rng.randrange(cells)
        return frame

    traffic = Traffic(bench.rng, make, load=0.9)
    for _ in range(cycles // 500):
        bench.backlog = bench.rng.random() < 0.2
        await bench.run(traffic, 500)
    bench.backlog = False
    await bench.finish_frames(traffic)
    bench.report("random_traffic")
    await bench.drain()


async def flush_cut_cell(bench, port, port_map, klass, first, last, cut=None):
    """Drive one cut-through cell, with a flush cut (source, destination, tag) in the same cycle if given,
    and return the copies taken, refused and cut by the decision."""
    dut = bench.dut
    dut.i_cell_valid.value = 1
    dut.i_cell_port.value = port
    dut.i_cell_first.value = int(first)
    dut.i_cell_last.value = int(last)
    dut.i_cell_discard.value = 0
    dut.i_cell_cut_through.value = 1
    dut.i_cell_port_map.value = port_map
    dut.i_cell_class.value = klass
    dut.i_cell_color.value = 0
    drive_flush_cut(dut, cut)
    await RisingEdge(dut.i_clk)
    await FallingEdge(dut.i_clk)
    dut.i_cell_valid.value = 0
    drive_flush_cut(dut, None)
    return int(dut.o_copies.value), int(dut.o_refused.value), int(dut.o_flush_cut.value)


def drive_flush_cut(dut, cut):
    dut.i_flush_cut_valid.value = int(cut is not None)
    src, dest, tag = cut or (0, 0, 0)
    dut.i_flush_cut_src.value = src
    dut.i_flush_cut_dest.value = dest
    dut.i_flush_cut_tag.value = tag


async def idle_cycles(bench, cycles, cut=None):
    dut = bench.dut
    for index in range(cycles):
        drive_flush_cut(dut, cut if index == 0 else None)
        await RisingEdge(dut.i_clk)
        await FallingEdge(dut.i_clk)
    drive_flush_cut(dut, None)


def depth_of(bench, queue):
    return field(int(bench.dut.o_queue_depth.value), queue, SETTING_W)


@cocotb.test()
async def flush_cuts(dut):
    """A flush cut stops the charges of one copy of a cut-through frame from its frame's next cell on and
    returns the cells charged so far at once. A cut that names another frame by its tag, or comes after
    the frame's last cell, changes nothing."""
    bench = Bench(dut)
    await bench.reset()
    ports = bench.ports
    klass = best_effort_class(bench)
    src = 0
    cut_dest = 1 % ports
    other = (ports - 1) if ports > 2 else 0
    port_map = (1 << cut_dest) | (1 << other)
    cells = 8
    cut_after = 3

    # Frame tag 1 is the first frame of the port after reset
    for frame_number in range(1, 5):
        tag = frame_number & 7
        base_cut = depth_of(bench, cut_dest * bench.classes + klass)
        base_other = depth_of(bench, other * bench.classes + klass)
        late = frame_number == 3
        wrong_tag = frame_number == 2
        seen_cut = 0
        for index in range(cells):
            first = index == 0
            last = index == cells - 1
            copies, refused, cut = await flush_cut_cell(bench, src, port_map, klass, first, last)
            assert refused == 0, f"frame {frame_number} cell {index}: refused {refused:b}"
            want_cut = cut_dest != other and not late and not wrong_tag and index == cut_after + 1
            cut_gone = cut_dest != other and not late and not wrong_tag and index > cut_after
            assert bool(cut >> cut_dest & 1) == want_cut, f"frame {frame_number} cell {index}: cut {cut:b}"
            assert bool(copies >> cut_dest & 1) == (not cut_gone), f"frame {frame_number} cell {index}: copies {copies:b}"
            assert copies >> other & 1, f"frame {frame_number} cell {index}: other copy not taken"
            seen_cut |= cut
            if index == cut_after and not late:
                await idle_cycles(bench, 2, cut=(src, cut_dest, (tag + 1) & 7 if wrong_tag else tag))
        if late:
            await idle_cycles(bench, 2, cut=(src, cut_dest, tag))
        await idle_cycles(bench, 3)
        charged = depth_of(bench, cut_dest * bench.classes + klass) - base_cut
        charged_other = depth_of(bench, other * bench.classes + klass) - base_other
        cut_applied = cut_dest != other and not late and not wrong_tag
        want = 0 if cut_applied else cells
        assert charged == want, f"frame {frame_number}: {charged} cells charged to the cut copy, want {want}"
        if other != cut_dest:
            assert charged_other == cells, f"frame {frame_number}: {charged_other} cells charged to the other copy"
        dut._log.info("frame %d: cut copy charged %d cells, other %d", frame_number, charged, charged_other)


def frame_cells(port, port_map, klass, cells, cut_through=True):
    """Cells of one frame, in order."""
    return [
        Cell(port=port, first=index == 0, last=index == cells - 1, port_map=port_map, klass=klass, color=0,
             cut_through=cut_through)
        for index in range(cells)
    ]


def scheduled_without_overflow(bench, reservations):
    klass = scheduled_class(bench)
    settings = bench.settings.copy()
    settings.profiles[klass].overflow = False
    for port, reservation in reservations.items():
        settings.reservation[bench.model.queue_of(port, klass)] = reservation
    settings.shared_size = bench.pages - COMMIT_MARGIN - sum(settings.reservation)
    bench.commit(settings)
    return klass


@cocotb.test()
async def refused_cut_through_charged(dut):
    """A cut-through copy refused after its first cell stays charged for the refused cell and every later
    cell of its frame, so that it carries the whole frame, and returns it all once."""
    bench = Bench(dut)
    await bench.reset()
    short, roomy, cells = 1, 2, 12
    klass = scheduled_without_overflow(bench, {short: 4, roomy: 64})
    bench.return_chance = 0.0
    short_queue = bench.model.queue_of(short, klass)
    roomy_queue = bench.model.queue_of(roomy, klass)

    refused_at = []
    for index, cell in enumerate(frame_cells(0, 1 << short | 1 << roomy, klass, cells)):
        refusals = sum(bench.refusals.values())
        await bench.cycle(cell)
        if sum(bench.refusals.values()) > refusals:
            refused_at.append(index)
        assert not int(dut.o_copies.value) >> short & 1 or index < 4, f"cell {index}: refused copy taken again"
    await bench.run(None, 3)
    short_depth = depth_of(bench, short_queue)
    roomy_depth = depth_of(bench, roomy_queue)
    dut._log.info("refused at cells %s, short queue charged %d, roomy queue %d", refused_at, short_depth, roomy_depth)
    assert refused_at == [4], f"short copy refused at cells {refused_at}, expected once at cell 4"
    assert short_depth == cells and roomy_depth == cells, "a queued copy does not carry its whole frame"

    # A later frame meets the full queue at its first cell, so its copy is never queued nor charged
    for cell in frame_cells(0, 1 << short | 1 << roomy, klass, cells):
        await bench.cycle(cell)
    await bench.run(None, 3)
    assert depth_of(bench, short_queue) == cells, "a copy refused at its first cell was charged"
    bench.report("refused_cut_through_charged")
    await bench.drain()


@cocotb.test()
async def refused_cut_through_stored(dut):
    """A held cut-through copy is charged only for the cells that the writer stores, which are the cells
    that another copy takes. A copy refused at a cell that no copy takes is charged for none from there,
    and a held copy cut after that point returns exactly the stored cells it was charged for."""
    bench = Bench(dut)
    await bench.reset()
    short, roomy, cells = 1, 2, 12
    klass = scheduled_without_overflow(bench, {short: 4, roomy: 8})
    bench.return_chance = 0.0
    short_queue = bench.model.queue_of(short, klass)
    roomy_queue = bench.model.queue_of(roomy, klass)

    # Check the only copy, refused at cell 4, which the writer does not store
    dut._log.info("only copy, refused at cell 4")
    for index, cell in enumerate(frame_cells(0, 1 << short, klass, cells)):
        await bench.cycle(cell)
        assert int(dut.o_held.value) == 0, f"cell {index}: a copy held on charge for a cell nobody takes"
    await bench.run(None, 3)
    charged = depth_of(bench, short_queue)
    dut._log.info("only copy charged %d cells", charged)
    assert charged == 4, f"only copy charged {charged} cells, stored 4"
    await bench.drain()

    # Check two copies, held from cell 4 while the other takes cells up to cell 7
    dut._log.info("two copies, refused at cells 4 and 8")
    bench.return_chance = 0.0
    held_cells = 0
    for index, cell in enumerate(frame_cells(0, 1 << short | 1 << roomy, klass, cells)):
        await bench.cycle(cell)
        held_cells += int(dut.o_held.value) >> short & 1
    await bench.run(None, 3)
    charged = {short: depth_of(bench, short_queue), roomy: depth_of(bench, roomy_queue)}
    dut._log.info("charges %s, short copy held on charge for %d cells", charged, held_cells)
    assert charged == {short: 8, roomy: 8}, f"charges {charged}, stored 8"
    assert held_cells == 4, f"short copy held on charge for {held_cells} cells, stored 4 after its refusal"
    await bench.drain()

    # Cut the held copy after the last stored cell and before the frame's last cell
    dut._log.info("two copies, held copy cut after the last stored cell")
    bench.return_chance = 0.0
    frame = frame_cells(0, 1 << short | 1 << roomy, klass, cells)
    for cell in frame[:10]:
        await bench.cycle(cell)
    returns = bench.model.cut_returns
    await bench.cycle(None, cut=(0, short, bench.model.frames[0].tag))
    for cell in frame[10:]:
        await bench.cycle(cell)
    await bench.run(None, 4)
    charged = {short: depth_of(bench, short_queue), roomy: depth_of(bench, roomy_queue)}
    dut._log.info("charges after the cut %s", charged)
    assert bench.model.cut_returns - returns == 1, "cut of the held copy not taken at admission"
    assert charged == {short: 0, roomy: 8}, f"charges {charged} after the cut"
    bench.report("refused_cut_through_stored")
    await bench.drain()


@cocotb.test()
async def cuts_back_to_back(dut):
    """Cuts of a refused copy and of another copy of the same frame on the next cycle both take effect, with
    and without a cell of the frame between them, and a cut with a cell of its frame in the same cycle
    applies from the next cell. Each cut copy returns exactly what it was charged, once, at its cut."""
    bench = Bench(dut)
    await bench.reset()
    refused, first, second, cells = 1, 2, 3 % bench.ports, 16
    reservations = {refused: 3, first: 64, second: 64}
    klass = scheduled_without_overflow(bench, reservations)
    bench.return_chance = 0.0
    queues = {port: bench.model.queue_of(port, klass) for port in reservations}
    port_map = sum(1 << port for port in reservations)

    # Idle cycles between the cuts: the refused copy, then the other one on the next cycle
    frame = frame_cells(0, port_map, klass, cells)
    for cell in frame[:6]:
        await bench.cycle(cell)
    tag = bench.model.frames[0].tag
    await bench.cycle(None, cut=(0, refused, tag))
    await bench.cycle(None, cut=(0, first, tag))
    await bench.cycle(frame[6])
    cut = int(dut.o_flush_cut.value)
    assert cut == (1 << refused | 1 << first), f"cuts {cut:b} at the cell after two cuts"
    for cell in frame[7:10]:
        await bench.cycle(cell)
    await bench.cycle(frame[10], cut=(0, second, tag))
    assert int(dut.o_flush_cut.value) == 0, "a cut applied to the cell of its own cycle"
    await bench.cycle(frame[11])
    assert int(dut.o_flush_cut.value) == 1 << second, "cut with a cell in its cycle not applied to the next cell"
    for cell in frame[12:]:
        await bench.cycle(cell)
    await bench.run(None, 3)
    charged = {port: depth_of(bench, queue) for port, queue in queues.items()}
    dut._log.info("charges after idle cuts: %s", charged)
    assert charged == {refused: 0, first: 0, second: 0}, f"charges {charged}"
    await bench.drain()

    # A cell of the frame between the two cuts
    bench.return_chance = 0.0
    frame = frame_cells(0, port_map, klass, cells)
    for cell in frame[:6]:
        await bench.cycle(cell)
    tag = bench.model.frames[0].tag
    await bench.cycle(None, cut=(0, refused, tag))
    await bench.cycle(frame[6], cut=(0, first, tag))
    assert int(dut.o_flush_cut.value) == 1 << refused, "first cut not applied at the next cell"
    await bench.cycle(frame[7])
    assert int(dut.o_flush_cut.value) == 1 << first, "second cut not applied at the cell after it"
    for cell in frame[8:]:
        await bench.cycle(cell)
    await bench.run(None, 3)
    charged = {port: depth_of(bench, queue) for port, queue in queues.items()}
    dut._log.info("charges with a cell between the cuts: %s", charged)
    assert charged == {refused: 0, first: 0, second: cells}, f"charges {charged}"
    bench.report("cuts_back_to_back")
    await bench.drain()


class UnchargedSources:
    """Every source of uncharged pages at once, with the count the unit must keep."""

    def __init__(self, bench, rng):
        self.bench = bench
        self.rng = rng
        self.ports = bench.ports
        self.line = deque([None] * UNCHARGED_LATENCY)
        self.uncharged = 0
        self.owed = 0
        self.left = 0
        self.discard = None
        self.discard_seen = False
        self.held = [0] * self.ports
        self.to_free = 0
        self.to_sweep = 0
        self.adds = {"release": 0, "discard": 0, "held": 0, "walker left": 0}
        # Keep the pages in flight to a quarter of the buffer
        self.cap = PAGES[self.ports] // 4

    def outstanding(self):
        return max(self.to_free, 0) + self.to_sweep + sum(self.held) + (self.discard or 0)

    def drive(self, adding):
        """Drive one cycle of events and return what the unit counts of them."""
        dut = self.bench.dut
        rng = self.rng
        event = {"add": 0, "frees": 0, "sweep": False, "reclaim_left": 0, "walker_left": 0}
        room = adding and self.outstanding() < self.cap

        # A released frame nearly every cycle, mostly short ones
        release = 0
        if room and rng.random() < 0.9:
            release = rng.randint(1, 256) if rng.random() < 0.05 else rng.randint(1, 3)
        dut.i_release_count_valid.value = int(release > 0)
        dut.i_release_count_pages.value = release
        event["add"] += release
        self.to_free += release
        self.adds["release"] += release

        # A discarded chain offered until reclaim takes it, counted once
        if self.discard is None and room and rng.random() < 0.05:
            self.discard = rng.randint(1, 256)
        ready = self.discard is not None and rng.random() < 0.3
        dut.i_discard_valid.value = int(self.discard is not None)
        dut.i_discard_ready.value = int(ready)
        dut.i_discard_pages.value = self.discard or 0
        if self.discard is not None and not self.discard_seen:
            event["add"] += self.discard
            self.to_free += self.discard
            self.adds["discard"] += self.discard
        self.discard_seen = self.discard is not None and not ready
        if ready:
            self.discard = None

        # Held pages, their frees and pages left behind a broken chain, on any walker
        held_valid = held_pages = held_free = left_valid = left_pages = 0
        for port in range(self.ports):
            if self.held[port] and rng.random() < 0.5:
                held_free |= 1 << port
                self.held[port] -= 1
                event["frees"] += 1
            if room and rng.random() < 0.1:
                pages = rng.randint(1, 16)
                held_valid |= 1 << port
                held_pages |= pages << (port * CELL_COUNT_W)
                self.held[port] += pages
                event["add"] += pages
                self.adds["held"] += pages
            if room and rng.random() < 0.02:
                pages = rng.randint(1, 4)
                left_valid |= 1 << port
                left_pages |= pages << (port * CELL_COUNT_W)
                event["add"] += pages
                event["walker_left"] += pages
                self.to_sweep += pages
                self.adds["walker left"] += pages
        dut.i_held_valid.value = held_valid
        dut.i_held_pages.value = held_pages
        dut.i_held_free.value = held_free
        dut.i_walker_left_valid.value = left_valid
        dut.i_walker_left_pages.value = left_pages

        # Reclaim frees one page a cycle, now and then a few ahead of their release count, and
        # leaves a few pages behind an uncorrectable link
        free = self.to_free > -4 and rng.random() < 0.7 and (adding or self.to_free > 0)
        dut.i_reclaim_free_valid.value = int(free)
        dut.i_reclaim_free_ready.value = int(free)
        if free:
            self.to_free -= 1
            event["frees"] += 1
        left = min(self.to_free, rng.randint(1, 3)) if adding and rng.random() < 0.01 else 0
        left = max(left, 0)
        dut.i_reclaim_left_valid.value = int(left > 0)
        dut.i_reclaim_left_pages.value = left
        self.to_free -= left
        self.to_sweep += left
        event["reclaim_left"] = left

        # The sweep frees left pages, and now and then a leaked page that was never counted
        sweep = self.to_sweep > 0 and rng.random() < 0.3
        if sweep:
            self.to_sweep -= 1
        sweep = sweep or (adding and rng.random() < 0.01)
        dut.i_sweep_free_valid.value = int(sweep)
        dut.i_sweep_free_ready.value = int(sweep)
        event["sweep"] = sweep
        return event

    def apply(self, event):
        """Count one cycle's events as the unit does, UNCHARGED_LATENCY edges after they arrive."""
        if event is None:
            return
        sweep_free = event["sweep"] and self.left > 0
        balance = self.uncharged + event["add"] - self.owed - event["frees"] - int(sweep_free)
        self.uncharged, self.owed = max(balance, 0), max(-balance, 0)
        self.left += event["reclaim_left"] + event["walker_left"] - int(sweep_free)

    async def cycle(self, adding):
        dut = self.bench.dut
        self.line.append(self.drive(adding))
        await RisingEdge(dut.i_clk)
        await FallingEdge(dut.i_clk)
        self.apply(self.line.popleft())
        got = int(dut.o_uncharged.value)
        assert got == min(self.uncharged, SETTING_MAX), (
            f"uncharged {got}, expected {self.uncharged} with {self.owed} frees owed"
        )

    def pending(self):
        return self.to_free > 0 or self.to_sweep > 0 or any(self.held) or self.discard is not None

    async def drain(self):
        """Run without new pages until every source is done, then let the walkers and reclaim go idle."""
        dut = self.bench.dut
        spins = 0
        while self.pending():
            await self.cycle(adding=False)
            spins += 1
            assert spins < 200_000, "uncharged pages never drained"
        for _ in range(UNCHARGED_LATENCY + 2):
            await self.cycle(adding=False)
        dut.i_walker_idle.value = (1 << self.bench.ports) - 1
        dut.i_reclaim_busy.value = 0
        for _ in range(4):
            await self.cycle(adding=False)


@cocotb.test()
async def uncharged_sources(dut):
    """Release counts every cycle beside discards, held and left pages of every walker, reclaim and
    sweep frees: every page is counted two edges after its event, and the count drains to zero."""
    bench = Bench(dut)
    await bench.reset()
    rng = random.Random(int(os.environ.get("ADMIT_SEED", "1")))
    sources = UnchargedSources(bench, rng)
    dut.i_walker_idle.value = 0
    dut.i_reclaim_busy.value = 1
    cycles = int(os.environ.get("ADMIT_CYCLES", "3000"))
    dut._log.info("uncharged sources: %d cycles of events on every source", cycles)
    most = 0
    for _ in range(cycles):
        await sources.cycle(adding=True)
        most = max(most, sources.uncharged)
    dut._log.info("uncharged sources: draining, %d pages counted at most", most)
    await sources.drain()
    assert sources.uncharged == 0 and sources.owed == 0 and sources.left == 0, "model not drained"
    assert int(dut.o_uncharged.value) == 0, "uncharged pages left after the drain"
    assert all(total > 0 for total in sources.adds.values()), f"a source never added pages: {sources.adds}"
    dut._log.info("uncharged sources: pages added %s, all counted and drained", sources.adds)


@cocotb.test()
async def uncharged_reset(dut):
    """Resets of one to seven edges while every source of uncharged pages is busy. The count starts again
    from zero, the checks that compare it with the events of earlier edges stay quiet across each reset, and
    the traffic after the last reset drains to zero."""
    bench = Bench(dut)
    await bench.reset()
    rng = random.Random(int(os.environ.get("ADMIT_SEED", "1")))
    dut.i_walker_idle.value = 0
    dut.i_reclaim_busy.value = 1
    for edges in (1, 2, 3, 5, 7):
        sources = UnchargedSources(bench, rng)
        for _ in range(200):
            await sources.cycle(adding=True)
        dut._log.info("uncharged reset: %d pages counted, reset for %d edges", sources.uncharged, edges)
        dut.i_rst_n.value = 0
        for _ in range(edges):
            await RisingEdge(dut.i_clk)
        await FallingEdge(dut.i_clk)
        dut.i_rst_n.value = 1
        assert int(dut.o_uncharged.value) == 0, f"uncharged pages left after a reset of {edges} edges"

    # Run and drain once more after the last reset
    sources = UnchargedSources(bench, rng)
    for _ in range(200):
        await sources.cycle(adding=True)
    await sources.drain()
    assert int(dut.o_uncharged.value) == 0, "uncharged pages left after the drain"
    dut._log.info("uncharged reset: every reset cleared the count, and the last traffic drained")


@cocotb.test()
async def cut_meets_frame_end(dut):
    """Cuts of the only copy of a cut-through frame, and of one copy of two, one cycle before the frame's
    last cell, in its cycle and one cycle after it. A cut taken at admission returns every charge of its
    copy three edges later and leaves none for the frame's end, and when it was the last paying copy the
    frame's stored pages count as uncharged until its writer end. A cut after the last cell changes
    nothing, and the copy returns its charges at the frame's end."""
    bench = Bench(dut)
    await bench.reset()
    klass = scheduled_without_overflow(bench, {1: 64, 2: 64})
    bench.return_chance = 0.0
    cells = 6
    for port_map, name in ((1 << 1, "only copy"), (1 << 1 | 1 << 2, "one of two")):
        for offset in (-1, 0, 1):
            orphans = bench.model.cut_orphans
            returns = bench.model.cut_returns
            frame = frame_cells(0, port_map, klass, cells)
            for cell in frame[:cells - 1 + min(offset, 0)]:
                await bench.cycle(cell)
            tag = bench.model.frames[0].tag
            if offset < 0:
                await bench.cycle(frame[-2], cut=(0, 1, tag))
                await bench.cycle(frame[-1])
            elif offset == 0:
                await bench.cycle(frame[-1], cut=(0, 1, tag))
            else:
                await bench.cycle(frame[-1])
                await bench.cycle(None, cut=(0, 1, tag))
            await bench.run(None, 4)
            taken = bench.model.cut_returns - returns
            unpaid = bench.model.cut_orphans - orphans
            dut._log.info("%s, cut %+d cycles from the last cell: %d returned at the cut, %d frames left unpaid, "
                          "uncharged %d", name, offset, taken, unpaid, int(dut.o_uncharged.value))
            assert taken == int(offset <= 0), f"{name}, offset {offset}: {taken} cuts returned at admission"
            assert unpaid == int(offset <= 0 and port_map == 1 << 1), f"{name}, offset {offset}: {unpaid} unpaid"
            await bench.drain()
    bench.report("cut_meets_frame_end")
