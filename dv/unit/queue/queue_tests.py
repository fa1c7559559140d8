# Queue unit tests against a Python model of queues, frame states and releases

import os
import random
from collections import Counter

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge, Timer

from queue_model import MAX_FRAME_LEN, Geometry, cells_of, field, join

WATCHDOG_CYCLES = 40000
LONE_LATENCY = 8
# Samples after a grant in which the export can still describe the granted frame: the cycle that registers
# the grant and 5 more
LOAD_CYCLES = 6
# Cycles from a new request to its earliest grant, because the port is chosen a cycle ahead
GRANT_LAG = 2
STALL_LIMIT = 300
# Cycles from the request of the operation that ends a frame's last reference to the count output: one into the
# finish register, the readers' port's longest wait with the flush's own slots, three through that port and one
# into the count
PORTS = Geometry().ports
COUNT_LIMIT = 1 + (PORTS + 1 + (PORTS + 3) // 2) + 4
DEBUG_QUEUE = int(os.environ["QUEUE_DEBUG"]) if os.environ.get("QUEUE_DEBUG") else None
DEBUG_FROM = int(os.environ.get("QUEUE_DEBUG_FROM", "0"))


class Frame:
    def __init__(self, ident, **values):
        self.ident = ident
        self.__dict__.update(values)
        self.copies = len(self.dests)
        self.shared = self.copies > 1 or self.cut_through
        self.placed = self.copies
        self.finished = 0
        self.granted = 0
        self.lone = 0
        self.end_length = None
        self.end_aborted = 0
        self.ingress = {}
        self.end_ingress = {}
        self.cut = {}
        # Copies whose charges admission took back at their cut, which the writer end returns none of
        self.returned = set()
        self.end_at = None
        self.end_state = "none"
        self.notify_cycle = None
        self.release_due = None
        self.released = False
        self.releasable = self.shared
        self.owed = False
        self.counted = False
        # Copies ended in the frame state's readers' port, by the cycle of their selection
        self.state_ended = 0

    def final_length(self, dest=None):
        if self.cut_through and dest in self.cut:
            return self.cut[dest] * 64
        return self.end_length if self.cut_through else self.length

    def final_aborted(self, dest):
        return int(self.cut_through and (bool(self.end_aborted) or dest in self.cut))

    def final_ingress(self, dest):
        return self.end_ingress[dest] if self.cut_through else self.ingress[dest]

    def end_word_fields(self, geo):
        """Writer end fields as the write pipeline sends them: a copy cut at admission is marked cut and
        returns no charge."""
        dests = range(geo.ports)
        return dict(
            head=self.head, src_port=self.src, length=self.end_length, aborted=self.end_aborted,
            ingress_cells=join([0 if d in self.returned else self.end_ingress.get(d, 0) for d in dests],
                               geo.cell_count_w),
            cut=sum(1 << d for d in set(self.cut) | self.returned),
            cut_cells=join([self.cut.get(d, 0) for d in dests], geo.cell_count_w),
            charged_cells=join([0 if d in self.returned else self.cut.get(d, 0) for d in dests], geo.cell_count_w))

    def bound_at(self, cycle, export):
        # A grant in the notice cycle already sees the end; the export one cycle later
        if not self.cut_through:
            return False
        if self.notify_cycle is None:
            return True
        return self.notify_cycle >= cycle if export else self.notify_cycle > cycle


class Walker:
    def __init__(self):
        self.state = "idle"
        self.frame = None
        self.grant_cycle = 0
        self.finish_at = 0
        self.idle_at = 0
        self.lone_expected = None
        self.lone_seen = False
        self.registered = None
        self.registered_cut = False
        self.cut_driven = False


class Bench:
    def __init__(self, dut, name):
        self.dut = dut
        self.geo = Geometry()
        seed = int(os.environ.get("QUEUE_SEED", "1")) * 7919 + sum(map(ord, name))
        self.rng = random.Random(seed)
        geo = self.geo
        self.cycle = 0
        self.frames = {}
        self.next_ident = 0
        self.queues = [[] for _ in range(geo.queues)]
        self.history = [[] for _ in range(geo.queues)]
        self.last_granted = [None] * geo.queues
        self.free_heads = list(range(geo.pages))
        self.rng.shuffle(self.free_heads)
        self.walkers = [Walker() for _ in range(geo.ports)]
        self.requests = [None] * geo.ports
        self.aimed = [False] * geo.ports
        self.pending_frame = None
        self.pending_end = None
        self.end_slot = None
        self.expect_notify = None
        self.admission_cuts = True
        # Copies cut at admission show in the writer state while their writer is active
        self.writer_refusals = True
        self.last_removal = None
        # Walkers that end a bound copy before its writer end cut it, as a refusal or a broken chain would
        self.walker_cuts = False
        self.walker_cut_takes = []
        self.ct_open = [None] * geo.ports
        self.outstanding = 0
        self.copy_limit = 24 if geo.variant == "formal" else 160
        self.enqueue_rate = 0.5
        self.request_rate = 0.3
        self.enqueue_on = True
        self.schedule_on = True
        self.release_rate = 0.8
        self.open = 1
        self.hold_walkers = False
        self.walk_delays = [1, 2, 5, 12, 30, 60]
        self.unicast_share = 0.55
        self.end_delays = [0, 1, 3, 10, 25, 60]
        self.last_grant = 0
        self.class_scheduled = self.rng.randrange(1 << geo.classes)
        self.max_length = [9000 + 37 * port for port in range(geo.ports)]
        self.backlog_mark = 64
        self.stats = dict(grants=0, releases=0, lone=0, notify_grants=0, bound_grants=0, finishes_in_a_row=0,
                          backlog=0, frames=0, drops=0, head_only=0)
        self.last_finish_head = None

        # Flush and charge returns
        self.flush_start = None
        self.flushing = None
        self.flush_removed = 0
        self.flush_refused = False
        self.flush_status = None
        self.flush_done = 0
        self.flush_detach = None
        self.flush_detached = 0
        self.expected_returns = Counter()
        self.returns_seen = 0
        self.pool_drops_seen = 0
        self.cut_expect = []
        self.cuts_seen = 0

        # Release counts by head: frames owed a count since a cycle, and counts the model does not owe yet
        self.owed = {}
        self.spare = {}
        self.count_latency = []
        self.counted_pages = 0
        self.owed_pages = 0
        self.worst_count = None

    # Set-up

    async def reset(self):
        dut = self.dut
        geo = self.geo
        # Hold reset before the first clock edge so that no check sees the random start state
        dut.i_rst_n.value = 0
        dut.i_open.value = 0
        dut.i_settings.value = geo.settings(self.class_scheduled, self.max_length, self.backlog_mark)
        dut.i_enqueue_valid.value = 0
        dut.i_enqueue_frame.value = 0
        dut.i_writer_end_valid.value = 0
        dut.i_writer_end.value = 0
        dut.i_writer_state.value = 0
        dut.i_writer_limit.value = 0
        dut.i_deq_valid.value = 0
        dut.i_deq_class.value = 0
        dut.i_walker_idle.value = 0
        dut.i_finish_valid.value = 0
        dut.i_finish_head.value = 0
        dut.i_finish_aborted.value = 0
        dut.i_finish_cut.value = 0
        dut.i_finish_src.value = 0
        dut.i_finish_lone.value = 0
        dut.i_release_ready.value = 0
        dut.i_flush_start.value = 0
        dut.i_flush_queue.value = 0
        await Timer(1, unit="ns")
        cocotb.start_soon(Clock(dut.i_clk, 10, unit="ns").start())
        for _ in range(5):
            await RisingEdge(dut.i_clk)
        await FallingEdge(dut.i_clk)
        dut.i_rst_n.value = 1

    def set_backlog_mark(self, mark):
        self.backlog_mark = mark
        self.dut.i_settings.value = self.geo.settings(self.class_scheduled, self.max_length, mark)

    # Stimulus

    def new_frame(self, dests=None, cut_through=None):
        rng = self.rng
        geo = self.geo
        if not self.free_heads:
            return None
        if dests is None:
            pick = rng.random()
            if pick < self.unicast_share:
                dests = [rng.randrange(geo.ports)]
            elif pick < 0.85:
                dests = sorted(rng.sample(range(geo.ports), rng.randint(1, geo.ports)))
            else:
                dests = list(range(geo.ports))
        src = rng.randrange(geo.ports)
        if cut_through is None:
            cut_through = rng.random() < 0.3
        if cut_through:
            free = [port for port in range(geo.ports) if self.ct_open[port] is None]
            if not free:
                cut_through = False
            else:
                src = rng.choice(free)
        if self.outstanding + len(dests) > self.copy_limit:
            return None
        head = self.free_heads.pop()
        length = 0 if cut_through else rng.choice([rng.randint(1, 200), rng.randint(1, 3000), rng.randint(9000, 9600)])
        frame = Frame(self.next_ident, head=head, length=length, stream=rng.randrange(1 << 12),
                      class_id=rng.randrange(geo.classes), color=rng.randrange(3), src=src, dests=dests,
                      cut_through=cut_through, epoch=rng.randrange(2))
        self.next_ident += 1

        # Ingress charges per copy, final at the enqueue or at the writer end, and copies cut by admission
        count_top = (1 << geo.cell_count_w) - 1
        frame.ingress = {dest: rng.randint(0, count_top) for dest in dests}
        if cut_through:
            frame.end_ingress = {dest: rng.randint(0, count_top) for dest in dests}
            frame.cut = {dest: rng.randint(1, 255) for dest in dests if rng.random() < 0.2}
        if cut_through:
            self.ct_open[src] = frame
            frame.end_length = rng.randint(65, 4000)
            frame.limit = rng.randint(frame.end_length, MAX_FRAME_LEN)
            frame.end_aborted = int(rng.random() < 0.2)
            if frame.end_aborted:
                frame.end_length = rng.randint(0, frame.end_length)
        return frame

    def frame_word(self, frame):
        return self.geo.frame.pack(head=frame.head, length=frame.length, stream=frame.stream, class_id=frame.class_id,
                                   color=frame.color, src_port=frame.src, port_map=sum(1 << d for d in frame.dests),
                                   cut_through=int(frame.cut_through), epoch=frame.epoch,
                                   ingress_cells=join([frame.ingress.get(d, 0) for d in range(self.geo.ports)],
                                                      self.geo.cell_count_w))

    def plan(self):
        rng = self.rng
        geo = self.geo
        dut = self.dut

        # Enqueue
        if self.pending_frame is None and self.enqueue_on and rng.random() < self.enqueue_rate:
            self.pending_frame = self.new_frame()
        dut.i_enqueue_valid.value = int(self.pending_frame is not None)
        if self.pending_frame is not None:
            dut.i_enqueue_frame.value = self.frame_word(self.pending_frame)

        # Writer end, oldest first, with requests raised a cycle early so that a grant can meet the notice
        if self.pending_end is None:
            for frame in self.frames.values():
                if frame.end_state == "waiting" and frame.end_at == self.cycle + 1:
                    self.aim_at(frame)
            waiting = [f for f in self.frames.values() if f.end_state == "waiting" and f.end_at <= self.cycle]
            if waiting:
                self.pending_end = min(waiting, key=lambda f: f.end_at)
        # The records take a writer end from its slot after a wait, so keep its queues requested meanwhile
        if self.end_slot is not None:
            self.aim_at(self.end_slot)
        dut.i_writer_end_valid.value = int(self.pending_end is not None)
        if self.pending_end is not None:
            frame = self.pending_end
            dut.i_writer_end.value = geo.writer_end.pack(**frame.end_word_fields(geo))
        self.drive_writer_state()

        # Scheduler requests, held until granted
        for port in range(geo.ports):
            if not self.schedule_on:
                if not self.aimed[port]:
                    self.requests[port] = None
                continue
            if self.requests[port] is not None and not self.aimed[port] and rng.random() < 0.03:
                self.requests[port] = None
            if self.requests[port] is None and rng.random() < self.request_rate:
                busy = [c for c in range(geo.classes) if self.queues[geo.queue_of(port, c)]]
                if busy and rng.random() < 0.85:
                    self.requests[port] = rng.choice(busy)
                else:
                    self.requests[port] = rng.randrange(geo.classes)
        self.drive_requests()

        # Walkers
        for walker in self.walkers:
            if walker.state == "busy" and self.cycle >= walker.finish_at:
                if walker.frame.shared:
                    if walker.lone_seen:
                        walker.state = "finish"
                        self.check_pending(walker.frame)
                else:
                    self.walk_done(walker)
            elif walker.state == "cool" and self.cycle >= walker.idle_at:
                walker.state = "idle"
        self.drive_walkers()
        dut.i_release_ready.value = int(rng.random() < self.release_rate)
        dut.i_open.value = self.open
        dut.i_flush_start.value = int(self.flush_start is not None)
        dut.i_flush_queue.value = self.flush_start or 0

    def drive_writer_state(self):
        """Publish each open cut-through frame's writer until the end slot takes its end. Admission refuses the
        copies of a frame's cut map early in the frame when the bench says so, so they show before any grant."""
        geo = self.geo
        words = []
        for port in range(geo.ports):
            frame = self.ct_open[port]
            if frame is None:
                words.append(0)
                continue
            refused = frame.cut if self.writer_refusals else {}
            words.append(geo.writer_state.pack(
                active=1, head=frame.head, cut=sum(1 << d for d in refused),
                cut_cells=join([refused.get(d, 0) for d in range(geo.ports)], geo.cell_count_w)))
        self.dut.i_writer_state.value = join(words, geo.writer_state.width)
        # A port without an open frame shows a limit that no bound head may take
        limits = [self.ct_open[port].limit if self.ct_open[port] is not None else 1 for port in range(geo.ports)]
        self.dut.i_writer_limit.value = join(limits, 14)

    def drive_requests(self):
        geo = self.geo
        self.driven = list(self.requests)
        self.dut.i_deq_valid.value = join([int(r is not None) for r in self.requests], 1)
        self.dut.i_deq_class.value = join([r or 0 for r in self.requests], geo.class_w)

    def drive_walkers(self):
        geo = self.geo
        self.dut.i_walker_idle.value = join([int(w.state == "idle") for w in self.walkers], 1)
        self.dut.i_finish_valid.value = join([int(w.state == "finish") for w in self.walkers], 1)
        self.dut.i_finish_head.value = join([w.frame.head if w.state == "finish" else 0 for w in self.walkers],
                                            geo.page_w)
        self.dut.i_finish_aborted.value = join([int(w.state == "finish" and w.frame.end_aborted)
                                                for w in self.walkers], 1)
        self.dut.i_finish_lone.value = join([int(w.state == "finish" and bool(w.lone_expected))
                                             for w in self.walkers], 1)
        self.finish_driven = [w.state == "finish" for w in self.walkers]
        for walker in self.walkers:
            walker.cut_driven = walker.state == "finish" and self.walker_cuts and self.writer_live(walker.frame)
        self.dut.i_finish_cut.value = join([int(w.cut_driven) for w in self.walkers], 1)
        self.dut.i_finish_src.value = join([w.frame.src if w.state == "finish" else 0 for w in self.walkers],
                                           self.geo.port_w)

    def writer_live(self, frame):
        """A walker still sees the writer of its frame, unless the notice reaches it in this cycle."""
        dut = self.dut
        if not frame.cut_through or frame.notify_cycle is not None:
            return False
        if int(dut.o_writer_end_notify.value):
            notice = self.geo.writer_end.unpack(int(dut.o_writer_end_notice.value))
            if notice["head"] == frame.head and notice["src_port"] == frame.src:
                return False
        return True

    def walk_done(self, walker):
        walker.state = "cool"
        walker.idle_at = self.cycle + self.rng.randint(0, 3)
        frame = walker.frame
        if not frame.shared:
            self.retire(frame)

    def retire(self, frame):
        del self.frames[frame.ident]
        self.free_heads.insert(0, frame.head)

    # Checks

    def sample(self):
        dut = self.dut
        self.observe_state_ops()
        self.check_release()
        self.check_notify()
        self.check_exports()
        self.check_finishes()
        self.check_writer_end()
        self.check_lone()
        self.check_grants()
        self.check_flush()
        self.check_returns()
        self.check_enqueue()
        self.check_count()
        if int(dut.o_enqueue_backlog.value):
            self.stats["backlog"] += 1

    def check_release(self):
        dut = self.dut
        if not (int(dut.o_release_valid.value) and int(dut.i_release_ready.value)):
            return
        release = self.geo.release.unpack(int(dut.o_release.value))
        matches = [f for f in self.frames.values() if f.head == release["head"]]
        assert matches, f"cycle {self.cycle}: release of page {release['head']} that holds no frame"
        frame = matches[0]
        assert frame.release_due is not None and frame.release_due < self.cycle, \
            f"cycle {self.cycle}: frame {frame.ident} released before its last reference dropped"
        assert not frame.released, f"cycle {self.cycle}: frame {frame.ident} released twice"
        want = dict(head=frame.head, cells=cells_of(frame.final_length()), head_only=frame.lone)
        assert release == want, f"cycle {self.cycle}: release {release}, want {want}"
        self.owe(frame, frame.release_due)
        assert frame.counted, f"cycle {self.cycle}: frame {frame.ident} released before its pages were counted"
        frame.released = True
        self.stats["releases"] += 1
        self.stats["head_only"] += frame.lone
        self.retire(frame)

    def check_notify(self):
        dut = self.dut
        notify = int(dut.o_writer_end_notify.value)
        if not notify:
            return
        assert self.end_slot is not None, f"cycle {self.cycle}: writer-end notice without an accepted end"
        frame = self.end_slot
        self.end_slot = None
        notice = self.geo.writer_end.unpack(int(dut.o_writer_end_notice.value))
        geo = self.geo
        want = dict(frame.end_word_fields(geo), uncharged_pages=0)
        assert notice == want, f"cycle {self.cycle}: notice {notice}, want {want}"
        frame.notify_cycle = self.cycle
        # The records took the end in the cycle before the notice, and its charges come back from then
        frame.end_state = "accepted"
        self.check_due(frame, self.cycle - 1)
        self.aim_at(frame)

    def check_exports(self, exact=False):
        dut = self.dut
        geo = self.geo
        nonempty = int(dut.o_q_nonempty.value)
        lengths = int(dut.o_q_head_length.value)
        bounds = int(dut.o_q_head_bound.value)
        ready = int(dut.u_heads.head_ready_r.value)
        for queue in range(geo.queues):
            flag = nonempty >> queue & 1
            model = self.queues[queue]
            if exact:
                assert flag == int(bool(model)), f"cycle {self.cycle}: queue {queue} non-empty {flag}, model {len(model)}"
            if not flag:
                assert bounds >> queue & 1 == 0, f"cycle {self.cycle}: empty queue {queue} shows bound"
                continue
            assert model, f"cycle {self.cycle}: queue {queue} non-empty but the model holds nothing"
            length = field(lengths, queue, 14)
            bound = bounds >> queue & 1
            if queue == self.flushing:
                continue
            if ready >> queue & 1:
                frame = model[0]
            else:
                # The next copy is loading, and the export still describes the granted frame
                assert not exact, f"cycle {self.cycle}: queue {queue} head not cached after settling"
                frame, granted_at = self.last_granted[queue]
                waited = self.cycle - granted_at
                assert waited <= LOAD_CYCLES, f"cycle {self.cycle}: queue {queue} loads its head for {waited} cycles"
                self.stats["load_cycles"] = max(self.stats.get("load_cycles", 0), waited)
            want_bound = frame.bound_at(self.cycle, export=True)
            assert bound == int(want_bound), f"cycle {self.cycle}: queue {queue} bound {bound}, frame {frame.ident}"
            # A bound head shows its frame's limit until the end slot holds its writer end
            if want_bound and frame.notify_cycle != self.cycle and self.end_slot is not frame:
                want = frame.limit
            else:
                want = frame.final_length(queue // geo.classes)
            assert length == want, f"cycle {self.cycle}: queue {queue} head length {length}, want {want}"

    def check_finishes(self):
        dut = self.dut
        ready = int(dut.o_finish_ready.value)
        waiting = [w for w in self.walkers if w.state == "finish"]
        for port, walker in enumerate(self.walkers):
            if ready >> port & 1 and self.finish_driven[port]:
                assert walker.state == "finish", f"cycle {self.cycle}: finish taken on idle port {port}"
                assert walker.registered is None, f"cycle {self.cycle}: port {port} finish taken over another"
                frame = walker.frame
                walker.registered = frame
                walker.registered_cut = walker.cut_driven
                frame.finished += 1
                if DEBUG_QUEUE is not None:
                    self.dut._log.info("cycle %d: finish of frame %d on port %d", self.cycle, frame.ident, port)
                if self.last_finish_head == frame.head:
                    self.stats["finishes_in_a_row"] += 1
                self.last_finish_head = frame.head
                self.walk_done(walker)
                self.check_due(frame)
        if not ready & sum(1 << p for p, driven in enumerate(self.finish_driven) if driven):
            self.last_finish_head = None
        del waiting

    def observe_state_ops(self):
        """Count, by frame, the copies whose end the readers' port of the frame state selected this cycle. The
        port's choice is taken from the unit; what each grant must answer follows from these counts."""
        dut = self.dut
        taken = int(dut.finish_take.value)
        for port, walker in enumerate(self.walkers):
            if taken >> port & 1:
                assert walker.registered is not None, f"cycle {self.cycle}: port {port} finish selected twice"
                walker.registered.state_ended += 1
                if walker.registered_cut:
                    frame = walker.registered
                    self.cut_expect.append((self.cycle + 1, frame.src, port, frame.head, True))
                    self.expect_return(frame, port)
                    self.walker_cut_takes.append((self.cycle, frame.ident, port))
                walker.registered = None
        if int(dut.drop_slot_valid_r.value) and int(dut.drop_slot_ready.value) and \
                not int(dut.drop_slot_direct_r.value):
            head = int(dut.drop_slot_head_r.value)
            for frame in self.frames.values():
                if frame.head == head:
                    frame.state_ended += 1
        if int(dut.o_flushed_valid.value):
            queue = self.queues[int(dut.o_flushed_queue.value)]
            if queue and queue[0].shared:
                queue[0].state_ended += 1

    def check_due(self, frame, since=None):
        since = self.cycle if since is None else since
        ended = not frame.cut_through or frame.end_state == "accepted"
        if frame.shared and ended and frame.finished == frame.placed:
            assert frame.release_due is None
            frame.release_due = self.cycle
            self.owe(frame, since)
        self.check_pending(frame)

    def check_pending(self, frame):
        """A frame whose every copy has ended or waits to hand in its finish is owed a count now."""
        ended = not frame.cut_through or frame.end_state == "accepted"
        waiting = sum(1 for w in self.walkers if w.state == "finish" and w.frame is frame)
        if frame.shared and ended and waiting and frame.finished + waiting == frame.placed:
            self.owe(frame, self.cycle)

    def count_pages(self, frame):
        return 1 if frame.lone else cells_of(frame.final_length())

    def owe(self, frame, since):
        if frame.owed:
            return
        frame.owed = True
        self.owed_pages += self.count_pages(frame)
        if frame.head in self.spare:
            cycle, pages = self.spare.pop(frame.head)
            self.matched_count(frame, since, cycle, pages)
        else:
            self.owed[frame.head] = (frame, since)

    def matched_count(self, frame, since, cycle, pages):
        want = self.count_pages(frame)
        assert pages == want, f"cycle {cycle}: frame {frame.ident} counted with {pages} pages, want {want}"
        assert not frame.counted, f"cycle {cycle}: frame {frame.ident} counted twice"
        frame.counted = True
        latency = max(0, cycle - since)
        self.count_latency.append(latency)
        if self.worst_count is None or latency > self.worst_count[0]:
            self.worst_count = (latency, frame.ident, since, cycle)

    def check_count(self):
        dut = self.dut
        if not int(dut.o_release_count_valid.value):
            return
        total = int(dut.o_release_count_pages.value)
        self.counted_pages += total
        # The count port carries the pages of up to two frames and no head, so take each frame's head and pages
        # from the lanes behind it; the pages each must carry come from the model
        lanes = int(dut.u_release.count_lane_valid_r.value)
        heads = int(dut.u_release.count_lane_head_r.value)
        page_w = self.geo.page_w
        summed = 0
        for lane in range(2):
            if not lanes >> lane & 1:
                continue
            head = heads >> (lane * page_w) & ((1 << page_w) - 1)
            pages_w = self.geo.cell_count_w + 1
            pages = int(dut.u_release.count_lane_pages_r.value) >> (lane * pages_w) & ((1 << pages_w) - 1)
            summed += pages
            if head in self.owed:
                frame, since = self.owed.pop(head)
                self.matched_count(frame, since, self.cycle, pages)
            else:
                assert head not in self.spare, f"cycle {self.cycle}: page {head} counted twice"
                self.spare[head] = (self.cycle, pages)
        assert summed == total, f"cycle {self.cycle}: count of {total} pages, lanes hold {summed}"

    def check_writer_end(self):
        dut = self.dut
        frame = self.pending_end
        if frame is None or not int(dut.o_writer_end_ready.value):
            return
        assert self.end_slot is None, f"cycle {self.cycle}: writer end taken while another waits in its slot"
        frame.end_state = "slot"
        self.pending_end = None
        self.end_slot = frame
        self.ct_open[frame.src] = None

    def aim_at(self, frame):
        """Request every queue that this frame heads, from a port whose walker is idle."""
        for port in frame.dests:
            queue = self.geo.queue_of(port, frame.class_id)
            if self.queues[queue] and self.queues[queue][0] is frame and self.walkers[port].state == "idle":
                self.requests[port] = frame.class_id
                self.aimed[port] = True

    def check_lone(self):
        dut = self.dut
        valid = int(dut.o_walk_lone_valid.value)
        lone = int(dut.o_walk_lone.value)
        for port, walker in enumerate(self.walkers):
            if valid >> port & 1:
                assert walker.state == "busy" and walker.frame.shared and not walker.lone_seen, \
                    f"cycle {self.cycle}: unexpected lone answer on port {port}"
                got = lone >> port & 1
                assert got == walker.lone_expected, f"cycle {self.cycle}: port {port} lone {got}, want " \
                                                    f"{walker.lone_expected}"
                walker.lone_seen = True
                self.stats["lone"] += got
            elif walker.state == "busy" and walker.frame.shared and not walker.lone_seen:
                assert self.cycle - walker.grant_cycle <= LONE_LATENCY, \
                    f"cycle {self.cycle}: port {port} lone answer late"

    def check_grants(self):
        dut = self.dut
        geo = self.geo
        ready = int(dut.o_deq_ready.value)
        valid_walk = int(dut.o_walk_valid.value)
        assert ready == valid_walk, f"cycle {self.cycle}: walk valid {valid_walk:b} against ready {ready:b}"
        assert ready & (ready - 1) == 0, f"cycle {self.cycle}: more than one dequeue {ready:b}"
        if not ready:
            return
        port = ready.bit_length() - 1
        class_id = self.driven[port]
        assert self.open, f"cycle {self.cycle}: grant while closed"
        assert class_id is not None, f"cycle {self.cycle}: grant on port {port} without a request"
        walker = self.walkers[port]
        assert walker.state == "idle", f"cycle {self.cycle}: grant on busy walker {port}"
        queue = geo.queue_of(port, class_id)
        assert self.queues[queue], f"cycle {self.cycle}: grant of empty queue {queue}"
        assert queue != self.flushing, f"cycle {self.cycle}: grant of queue {queue} while it is flushed"
        frame = self.queues[queue].pop(0)
        self.last_granted[queue] = (frame, self.cycle)
        self.history[queue].append((self.cycle, "grant", frame.ident, frame.head))
        self.outstanding -= 1
        walk = geo.walk.unpack(field(int(dut.o_walk.value), port, geo.walk.width))
        copy = geo.copy.unpack(walk["copy"])
        bound = frame.bound_at(self.cycle, export=False)
        want = dict(head=frame.head, stream=frame.stream, src_port=frame.src, cut_through=int(frame.cut_through),
                    shared=int(frame.shared))
        got = {key: copy[key] for key in want}
        assert got == want, f"cycle {self.cycle}: port {port} walk {got}, want {want} (frame {frame.ident}), " \
                            f"queue {queue} then holds {[(f.ident, f.head) for f in self.queues[queue][:6]]}, " \
                            f"history {self.history[queue][-8:]}"
        assert walk["class_id"] == class_id and walk["scheduled"] == (self.class_scheduled >> class_id & 1)
        assert walk["bound"] == int(bound), f"cycle {self.cycle}: port {port} bound {walk['bound']}, want {bound}"
        if not bound:
            assert copy["length"] == frame.final_length(port), \
                f"cycle {self.cycle}: port {port} length {copy['length']}, want {frame.final_length(port)}"
            assert copy["ingress_cells"] == frame.final_ingress(port), \
                f"cycle {self.cycle}: port {port} ingress cells {copy['ingress_cells']}, want {frame.final_ingress(port)} " \
                f"(frame {frame.ident}, cut-through {frame.cut_through}, copies {frame.dests})"
            want_aborted = frame.final_aborted(port)
            want_cut = int(frame.cut_through and port in frame.cut)
            assert copy["cut"] == want_cut, f"cycle {self.cycle}: port {port} cut {copy['cut']}, want {want_cut}"
            assert copy["aborted"] == want_aborted, \
                f"cycle {self.cycle}: port {port} aborted {copy['aborted']}, want {want_aborted}"
        else:
            self.stats["bound_grants"] += 1
        if frame.notify_cycle == self.cycle:
            self.stats["notify_grants"] += 1

        # Lone when every other copy's end was selected by the readers' port in this cycle or earlier
        frame.granted += 1
        if frame.shared:
            remaining = frame.copies - frame.state_ended
            # A copy cut by admission is never lone, since the frame holds cells past its cut. Without the writer
            # state the grant sees the cut only once the writer end reached the head.
            cut = frame.cut_through and port in frame.cut and (self.writer_refusals or not bound)
            frame.lone = int(remaining == 1 and not cut)
            if remaining == 1 and cut and bound:
                self.stats["refused_last_bound"] = self.stats.get("refused_last_bound", 0) + 1
            walker.lone_expected = frame.lone
        walker.state = "busy"
        walker.frame = frame
        walker.grant_cycle = self.cycle
        walker.lone_seen = False
        delay = self.rng.choice(self.walk_delays)
        walker.finish_at = 10 ** 9 if self.hold_walkers else self.cycle + delay
        self.requests[port] = None
        self.aimed[port] = False
        self.stats["grants"] += 1
        self.last_grant = self.cycle

    def expect_return(self, frame, dest):
        queue = self.geo.queue_of(dest, frame.class_id)
        # A removed copy whose writer end is not yet under way is cut at admission, which takes its
        # charges back there, so the writer end and the owed return that follows it carry none
        if frame.cut_through and frame.end_state == "waiting" and self.pending_end is not frame \
                and self.admission_cuts:
            frame.returned.add(dest)
        if dest in frame.returned:
            charge = (queue, frame.src, 0, 0)
        else:
            charge = (queue, frame.src, cells_of(frame.final_length(dest)), frame.final_ingress(dest))
        self.expected_returns[charge] += 1

    def check_flush(self):
        dut = self.dut
        geo = self.geo
        status = int(dut.o_flush_status.value)
        busy = status & 1
        if int(dut.flush_detach.value):
            self.flush_detach = self.cycle
            self.flush_detached = int(dut.flush_count.value)
        if int(dut.o_flushed_valid.value):
            queue = int(dut.o_flushed_queue.value)
            assert queue == self.flushing, f"cycle {self.cycle}: removal from queue {queue}, flushing {self.flushing}"
            assert self.queues[queue], f"cycle {self.cycle}: removal from queue {queue} that the model holds empty"
            frame = self.queues[queue].pop(0)
            self.history[queue].append((self.cycle, "flush", frame.ident, frame.head))
            self.outstanding -= 1
            self.flush_removed += 1
            self.last_removal = (self.cycle, frame.ident)
            self.expect_return(frame, queue // geo.classes)
            # A copy removed while its writer is active asks the writer to stop charging it
            if frame.cut_through and (frame.end_state in ("waiting", "slot") or frame.notify_cycle is None):
                self.cut_expect.append((self.cycle + 1, frame.src, queue // geo.classes, frame.head,
                                        frame.end_state in ("waiting", "slot")))
            if frame.shared:
                frame.finished += 1
                self.check_due(frame)
            else:
                frame.release_due = self.cycle
                frame.releasable = True
                self.owe(frame, self.cycle)
        if int(dut.o_flush_done.value):
            assert self.flushing is not None, f"cycle {self.cycle}: flush done without a flush"
            assert not busy, f"cycle {self.cycle}: flush done while busy"
            removed = status >> 16
            assert removed == self.flush_removed, \
                f"cycle {self.cycle}: status counts {removed} removed copies, model {self.flush_removed}"
            assert (status >> 8) & 0x7F == self.flushing, f"cycle {self.cycle}: status queue {(status >> 8) & 0x7F}"
            self.flushing = None
            self.flush_done += 1
        elif self.flushing is not None and self.flush_start is None:
            assert busy, f"cycle {self.cycle}: flush of queue {self.flushing} not busy"
        if self.flush_start is not None:
            if self.flushing is None:
                self.flushing = self.flush_start
                self.flush_removed = 0
                self.flush_refused = False
            else:
                self.flush_refused = True
            self.flush_start = None
        elif self.flushing is None:
            assert not busy, f"cycle {self.cycle}: flush busy without a flush"
        self.flush_status = status

    def check_returns(self):
        dut = self.dut
        due = [entry for entry in self.cut_expect if entry[0] == self.cycle]
        self.cut_expect = [entry for entry in self.cut_expect if entry[0] > self.cycle]
        if int(dut.o_flush_cut_valid.value):
            got = (int(dut.o_flush_cut_src.value), int(dut.o_flush_cut_dest.value), int(dut.o_flush_cut_head.value))
            assert any(entry[1:4] == got for entry in due), f"cycle {self.cycle}: flush cut {got} not expected"
            self.cuts_seen += 1
        else:
            assert not any(entry[4] for entry in due), f"cycle {self.cycle}: flush cut missing for {due}"
        if int(dut.o_copy_pool_drop_valid.value):
            self.pool_drops_seen += 1
        if not int(dut.o_charge_return_valid.value):
            return
        charge = self.geo.charge.unpack(int(dut.o_charge_return.value))
        key = (charge["queue_id"], charge["src_port"], charge["cells"], charge["ingress_cells"])
        assert self.expected_returns[key] > 0, \
            f"cycle {self.cycle}: charge return {charge} not expected, expected {dict(+self.expected_returns)}"
        self.expected_returns[key] -= 1
        self.returns_seen += 1

    async def flush(self, queue, limit=2000):
        """Start a flush of one queue and step until it is done."""
        self.flush_start = queue
        done = self.flush_done
        for _ in range(limit):
            await self.step()
            if self.flush_done > done:
                return
        raise AssertionError(f"flush of queue {queue} not done within {limit} cycles")

    def check_enqueue(self):
        dut = self.dut
        frame = self.pending_frame
        if frame is None or not int(dut.o_enqueue_ready.value):
            return
        self.pending_frame = None
        self.frames[frame.ident] = frame
        for port in frame.dests:
            self.queues[self.geo.queue_of(port, frame.class_id)].append(frame)
            self.history[self.geo.queue_of(port, frame.class_id)].append((self.cycle, "push", frame.ident, frame.head))
        self.outstanding += frame.copies
        self.stats["frames"] += 1
        if frame.cut_through:
            frame.end_state = "waiting"
            frame.end_at = self.cycle + self.rng.choice(self.end_delays)

    # Running

    async def step(self):
        self.plan()
        await ReadOnly()
        if DEBUG_QUEUE is not None and DEBUG_FROM <= self.cycle:
            self.debug(DEBUG_QUEUE)
        self.sample()
        self.check_progress()
        await FallingEdge(self.dut.i_clk)
        self.cycle += 1
        assert self.cycle < WATCHDOG_CYCLES, "cycle watchdog expired"

    def debug(self, queue):
        dut = self.dut
        geo = self.geo
        heads = dut.u_heads
        count = field(int(heads.count_base_r.value), queue, geo.page_w + 1)
        ready = int(heads.head_ready_r.value) >> queue & 1
        copy = geo.copy.unpack(field(int(heads.head_copy_r.value), queue, geo.copy.width))
        dut._log.info("cycle %d queue %d: count %d ready %d head %s place %s enq_q %s fire %s drop %s f3 %s/%s",
                      self.cycle, queue, count, ready, copy, dut.place.value, dut.enqueue_queues.value,
                      dut.fire.value, dut.enqueue_drop.value, heads.f3_valid_r.value, heads.f3_queue_r.value)
        state = dut.u_frame_state
        dut._log.info("cycle %d state: grant %s writer %s init %s hold %s finish %s/%s walkers %s",
                      self.cycle, state.i_grant_valid.value, state.i_writer_valid.value,
                      state.i_init_valid.value, dut.release_hold.value, state.i_finish_valid.value,
                      state.o_finish_ready.value, [w.state for w in self.walkers])

    def check_progress(self):
        # Some port could be granted: a grant must follow within a bounded time
        geo = self.geo
        if not self.open:
            self.last_grant = self.cycle
            return
        for port in range(geo.ports):
            request = self.driven[port]
            if request is not None and self.walkers[port].state == "idle" and \
                    self.queues[geo.queue_of(port, request)]:
                assert self.cycle - self.last_grant < STALL_LIMIT, f"cycle {self.cycle}: no grant for too long"
                return
        self.last_grant = self.cycle

    async def settle(self, cycles):
        """Stop new work, let walkers finish and check the exports exactly."""
        self.enqueue_on = False
        self.schedule_on = False
        for _ in range(cycles):
            await self.step()
        assert self.pending_frame is None
        self.check_exports(exact=True)

    async def gates_open(self):
        """Every port with a waiting frame requests in the same cycle."""
        geo = self.geo
        ports = []
        for port in range(geo.ports):
            busy = [c for c in range(geo.classes) if self.queues[geo.queue_of(port, c)]]
            if busy and self.walkers[port].state == "idle":
                self.requests[port] = self.rng.choice(busy)
                self.aimed[port] = True
                ports.append(port)
        start = self.cycle
        granted = []
        for _ in range(len(ports) + GRANT_LAG + 3):
            before = self.stats["grants"]
            await self.step()
            if self.stats["grants"] > before:
                granted.append(self.cycle - 1)
        assert len(granted) == len(ports), f"cycle {start}: gates opened on {ports}, grants at {granted}"
        assert granted == list(range(start + GRANT_LAG, start + GRANT_LAG + len(ports))), \
            f"cycle {start}: grants not on consecutive cycles from cycle {start + GRANT_LAG}: {granted}"
        for port in ports:
            self.aimed[port] = False
        return len(ports)

    async def drain(self, limit=6000):
        self.enqueue_on = False
        self.schedule_on = True
        for _ in range(limit):
            await self.step()
            done = (self.pending_frame is None and not any(self.queues) and
                    all(w.state == "idle" for w in self.walkers) and self.pending_end is None and
                    self.end_slot is None and
                    all(not f.releasable or f.released for f in self.frames.values()))
            if done:
                break
        for _ in range(10):
            await self.step()
        left = [f.ident for f in self.frames.values()]
        assert not any(self.queues), f"copies never granted: {[len(q) for q in self.queues]}"
        assert not left, f"frames never retired: {left}"
        self.check_exports(exact=True)
        free = int(self.dut.u_pool.o_free_count.value)
        assert free == self.geo.pages, f"copy entries not returned: {free} of {self.geo.pages} free"
        missing = dict(+self.expected_returns)
        assert not missing, f"charge returns never made: {missing}"
        assert not self.owed, f"frames never counted: {[(f.ident, since) for f, since in self.owed.values()]}"
        assert not self.spare, f"counts that match no released frame: {self.spare}"
        assert self.counted_pages == self.owed_pages, \
            f"{self.counted_pages} pages counted, {self.owed_pages} released"


async def hand_driven_bench(dut, name):
    """A bench out of reset with its own enqueues and scheduler requests off, for tests that drive both."""
    bench = Bench(dut, name)
    await bench.reset()
    bench.enqueue_on = False
    bench.schedule_on = False
    return bench


@cocotb.test()
async def random_traffic(dut):
    """Random unicast, multicast and cut-through frames with random dequeues, settles and gate openings."""
    bench = Bench(dut, "random_traffic")
    await bench.reset()
    rounds = 5 if bench.geo.variant == "formal" else 4
    gate_ports = 0
    for round_index in range(rounds):
        bench.enqueue_on = True
        bench.schedule_on = True
        for _ in range(700):
            await bench.step()
        await bench.settle(90)
        gate_ports += await bench.gates_open()
        dut._log.info("round %d, cycle %d: %s", round_index, bench.cycle, bench.stats)
    await bench.drain()
    stats = bench.stats
    dut._log.info("done at cycle %d: %s, gate grants %d", bench.cycle, stats, gate_ports)
    assert stats["bound_grants"] > 0, "no grant of a cut-through frame before its writer ended"
    if bench.geo.ports > 2:
        assert stats["notify_grants"] > 0, "no grant in the cycle of a writer-end notice"
    assert stats["releases"] > 0 and stats["lone"] > 0 and stats["head_only"] > 0


@cocotb.test()
async def broadcast_finish_burst(dut):
    """Broadcast frames whose walkers all finish in the same cycle."""
    bench = Bench(dut, "broadcast_finish_burst")
    geo = bench.geo
    await bench.reset()
    bench.schedule_on = False
    for round_index in range(6):
        frame = bench.new_frame(dests=list(range(geo.ports)), cut_through=round_index % 2 == 1)
        bench.pending_frame = frame
        bench.enqueue_on = False
        while bench.pending_frame is not None:
            await bench.step()
        frame.end_at = 10 ** 9
        for _ in range(geo.ports + 10):
            await bench.step()
        bench.hold_walkers = True
        if round_index == 5:
            # The writer ends first and the scheduler, asking a cycle ahead, is granted in the notice cycle
            notified = bench.stats["notify_grants"]
            frame.end_at = bench.cycle + 1
            while frame.end_state != "accepted":
                await bench.step()
            for _ in range(geo.ports + 4):
                await bench.step()
            assert all(w.state == "busy" for w in bench.walkers), "copies not granted after the writer end"
            assert bench.stats["notify_grants"] == notified + 1, "no grant in the notice cycle"
        else:
            await bench.gates_open()
            if frame.cut_through:
                frame.end_at = bench.cycle
        for _ in range(LONE_LATENCY + 4):
            await bench.step()
        assert not frame.cut_through or frame.end_state == "accepted"
        # Release every walker at once
        bench.hold_walkers = False
        for walker in bench.walkers:
            walker.finish_at = bench.cycle
        before = bench.stats["finishes_in_a_row"]
        for _ in range(geo.ports + 8):
            await bench.step()
        in_a_row = bench.stats["finishes_in_a_row"] - before
        assert in_a_row == geo.ports - 1, f"round {round_index}: {in_a_row + 1} finishes on consecutive cycles"
        for _ in range(70):
            await bench.step()
        assert frame.released, f"round {round_index}: frame not released"
    await bench.drain()
    dut._log.info("done at cycle %d: %s", bench.cycle, bench.stats)


@cocotb.test()
async def distinct_last_finish_burst(dut):
    """A cut-through unicast frame for every walker, each writer ended before the walk, so that each walker holds
    its frame's last reference, and every walker raising its finish in the same cycle."""
    bench = await hand_driven_bench(dut, "distinct_last_finish_burst")
    geo = bench.geo
    for round_index in range(3):
        bench.hold_walkers = True
        frames = []
        for port in range(geo.ports):
            frame = await new_frame_when_room(bench, dests=[port], cut_through=True)
            await hand_over(bench, frame)
            frame.end_at = bench.cycle
            frames.append(frame)
        while any(frame.end_state != "accepted" for frame in frames):
            await bench.step()
        assert all(frame.cut_through for frame in frames), "a frame was not cut-through"
        # Every walker takes its frame and holds it
        for port, frame in enumerate(frames):
            bench.requests[port] = frame.class_id
            bench.aimed[port] = True
        for _ in range(200):
            if all(walker.frame is frame and walker.state == "busy" and walker.lone_seen
                   for walker, frame in zip(bench.walkers, frames)):
                break
            await bench.step()
        assert all(walker.frame is frame for walker, frame in zip(bench.walkers, frames)), "frames not all walked"
        for port in range(geo.ports):
            bench.aimed[port] = False
        bench.hold_walkers = False
        for walker in bench.walkers:
            walker.finish_at = bench.cycle
        for _ in range(geo.ports + 40):
            await bench.step()
        assert all(frame.released for frame in frames), f"round {round_index}: frames not released"
        dut._log.info("round %d, cycle %d: %d frames released, worst count %s", round_index, bench.cycle,
                      len(frames), bench.worst_count)
    await bench.drain()
    worst = max(bench.count_latency)
    dut._log.info("done at cycle %d: worst %d cycles from the last copy to the count, %s", bench.cycle, worst,
                  bench.stats)
    assert worst <= COUNT_LIMIT, f"a count came {worst} cycles after the last copy ended, bound {COUNT_LIMIT}"


@cocotb.test()
async def backlog_flag(dut):
    """The backlog flag rises above the mark and falls when the FIFO drains."""
    bench = Bench(dut, "backlog_flag")
    geo = bench.geo
    await bench.reset()
    mark = 3 if geo.variant == "formal" else 20
    bench.set_backlog_mark(mark)
    bench.schedule_on = False
    bench.enqueue_on = False
    seen = False
    for _ in range(12):
        bench.pending_frame = bench.new_frame(dests=list(range(geo.ports)), cut_through=False)
        while bench.pending_frame is not None:
            await bench.step()
            seen |= bool(int(dut.o_enqueue_backlog.value))
    for _ in range(geo.ports * 12 + 10):
        await bench.step()
        seen |= bool(int(dut.o_enqueue_backlog.value))
    assert seen, "backlog flag never rose"
    assert not int(dut.o_enqueue_backlog.value), "backlog flag still up after the FIFO drained"
    await bench.drain()


@cocotb.test()
async def pool_exhaustion(dut):
    """More copies than pool entries: the excess is dropped, counted and released."""
    bench = Bench(dut, "pool_exhaustion")
    geo = bench.geo
    if geo.variant != "formal":
        dut._log.info("the pool cannot be exhausted at the %s size within this test", geo.variant)
        return
    await bench.reset()
    bench.schedule_on = False
    bench.enqueue_on = False
    bench.copy_limit = 10 ** 6
    placed = 0
    drops = 0
    for round_index in range(2):
        bench.schedule_on = False
        for _ in range(40):
            frame = bench.new_frame(cut_through=False)
            if frame is None:
                break
            bench.pending_frame = frame
            while bench.pending_frame is not None:
                await bench.step()
            # Copies past the pool size are dropped in expansion order
            kept = 0
            for port in frame.dests:
                queue = geo.queue_of(port, frame.class_id)
                if placed < geo.pages:
                    placed += 1
                    kept += 1
                else:
                    bench.queues[queue].remove(frame)
                    bench.outstanding -= 1
                    drops += 1
                    bench.expect_return(frame, port)
            frame.placed = kept
            if kept == 0:
                frame.release_due = bench.cycle
                frame.releasable = True
        for _ in range(80):
            await bench.step()
        count = int(dut.u_place.drop_count_r.value)
        assert count == drops, f"round {round_index}: drop count {count}, want {drops}"
        assert bench.pool_drops_seen == drops, f"round {round_index}: {bench.pool_drops_seen} drops reported"
        dut._log.info("round %d: %d copies placed, %d dropped", round_index, placed, drops)
        await bench.drain()
        placed = 0
    bench.stats["drops"] = drops
    dut._log.info("done at cycle %d: %s", bench.cycle, bench.stats)


@cocotb.test()
async def fix_race(dut):
    """Heads fetched after a writer end but before the length fix of their entry reaches memory."""
    bench = await hand_driven_bench(dut, "fix_race")
    geo = bench.geo
    races = 0
    for round_index in range(4):
        # One frame ahead in every port's queue, then a cut-through broadcast behind it
        for port in range(geo.ports):
            bench.pending_frame = bench.new_frame(dests=[port], cut_through=False)
            bench.pending_frame.class_id = 0
            while bench.pending_frame is not None:
                await bench.step()
        frame = bench.new_frame(dests=list(range(geo.ports)), cut_through=True)
        frame.class_id = 0
        bench.pending_frame = frame
        while bench.pending_frame is not None:
            await bench.step()
        frame.end_at = 10 ** 9
        for _ in range(3 * geo.ports + 10):
            await bench.step()
        frame.end_at = bench.cycle
        while frame.end_state != "accepted":
            await bench.step()
        # Grant every port at once so that fetches overtake the fixes
        for port in range(geo.ports):
            bench.requests[port] = 0
            bench.aimed[port] = True
        for _ in range(geo.ports + 8):
            await bench.step()
            fetch = int(dut.u_heads.f2_valid_r.value)
            fix = int(dut.u_cut_through.o_fix_valid.value)
            races += fetch and fix
        for port in range(geo.ports):
            bench.aimed[port] = False
        await bench.drain()
    dut._log.info("done at cycle %d: %d cycles with a fetch and a pending fix, %s", bench.cycle, races, bench.stats)
    assert races > 0, "no fetch met a pending length fix"


async def enqueue_copies(bench, copies):
    """Enqueue unicast and broadcast frames back to back until they hold the given number of copies."""
    geo = bench.geo
    frames = []
    while copies > 0:
        if copies >= geo.ports and bench.rng.random() < 0.5:
            dests = list(range(geo.ports))
        else:
            dests = [bench.rng.randrange(geo.ports)]
        frame = bench.new_frame(dests=dests, cut_through=False)
        assert frame is not None, f"cycle {bench.cycle}: no frame head or copy left for the burst"
        bench.pending_frame = frame
        while bench.pending_frame is not None:
            await bench.step()
        copies -= len(dests)
        frames.append(frame)
    return frames


@cocotb.test()
async def pool_cache_refill(dut):
    """A burst of copies empties the pool's entry cache while its free lists still hold entries."""
    bench = Bench(dut, "pool_cache_refill")
    geo = bench.geo
    if geo.variant != "formal":
        dut._log.info("the pool cache cannot be emptied against its lists at the %s size within this test",
                      geo.variant)
        return
    await bench.reset()
    bench.schedule_on = False
    bench.enqueue_on = False
    bench.copy_limit = geo.pages
    gaps = []
    watching = [True]

    async def watch():
        # Count cycles with a copy waiting, no entry ready and entries left in the pool
        while watching[0]:
            await FallingEdge(dut.i_clk)
            await ReadOnly()
            if int(dut.u_place.valid_r.value) and not int(dut.alloc_valid.value) and not int(dut.pool_empty.value):
                gaps.append(bench.cycle)

    watcher = cocotb.start_soon(watch())

    # Take three quarters of the pool, so a quarter stays in the never-used region
    used = geo.pages * 3 // 4
    await enqueue_copies(bench, used)
    dut._log.info("cycle %d: %d copies enqueued, none granted yet", bench.cycle, used)

    # Let the walkers finish every copy, so the freed entries spill past the cache into the lists
    await bench.drain()
    pool = dut.u_pool
    lists = [int(pool.list_count_r[index].value) for index in range(2)]
    dut._log.info("cycle %d: all copies finished, cache holds %d entries, lists hold %s, %d never used",
                  bench.cycle, int(pool.count_r.value), lists, geo.pages - int(pool.bump_r.value))

    # Enqueue a burst that outruns the cache and the never-used region while the lists still hold entries
    bench.schedule_on = False
    frames = await enqueue_copies(bench, used)
    for _ in range(40):
        await bench.step()
    dut._log.info("cycle %d: burst of %d copies in %d frames enqueued, %d cycles waited on the refill",
                  bench.cycle, used, len(frames), len(gaps))

    # Check that no copy was dropped and that every copy is granted in order
    drops = int(dut.u_place.drop_count_r.value)
    assert drops == 0, f"{drops} copies dropped while the pool still held free entries"
    queued = sum(len(queue) for queue in bench.queues)
    assert queued == used, f"model holds {queued} copies after the burst, want {used}"
    await bench.drain()
    watching[0] = False
    await watcher
    assert gaps, "the burst never found the cache empty with entries left in the free lists"
    dut._log.info("done at cycle %d: refill waits at cycles %s, %s", bench.cycle, gaps[:8], bench.stats)


# Readers' operations as the frame state's decide stage numbers them
READ_KINDS = {0: "finish", 1: "flush", 2: "drop", 3: "release"}


class StateWatch:
    """Follows every frame-state decision against the copies and writer that the bench handed over. In one cycle
    the grant sees the decisions of earlier cycles only, and the writer port sees the readers' port's decision."""

    def __init__(self, bench):
        self.bench = bench
        self.dut = bench.dut
        self.live = {}
        self.log = []
        self.running = False
        self.counts = {name: 0 for name in ("grant", "init", "writer end", "finish", "flush", "drop", "release")}

    def start(self):
        self.running = True
        return cocotb.start_soon(self.run())

    def ops_on(self, head, since=0):
        return [op for _, op_head, op, _ in self.log[since:] if op_head == head]

    async def run(self):
        dut = self.dut
        state = dut.u_frame_state
        grant_head = None
        refcount_top = 1 << self.bench.geo.refcount_w
        # The writer's part holds target, writing and the frame's cells, from the top bit down
        cell_w = self.bench.geo.cell_count_w
        while self.running:
            await FallingEdge(dut.i_clk)
            await ReadOnly()
            if not int(dut.i_rst_n.value):
                continue
            if int(state.gr_decide_valid_r.value) and grant_head is not None:
                left = (int(state.gr_target.value) - int(state.gr_ended.value)) % refcount_top
                self.record("grant", grant_head, left, None)
            grant_head = int(state.gr_read_head_r.value) if int(state.gr_read_valid_r.value) else None
            if int(state.rd_decide_valid_r.value):
                op = READ_KINDS[int(state.rd_decide_kind_r.value)]
                head = int(state.rd_decide_head_r.value)
                writer = int(state.rd_writer.value) >> cell_w
                left = ((writer >> 1) - int(state.rd_base.value)) % refcount_top
                self.record(op, head, left, writer & 1, int(state.rd_decide_count_r.value))
            if int(state.wr_decide_valid_r.value):
                head = int(state.wr_decide_head_r.value)
                if int(state.wr_decide_init_r.value):
                    self.record("init", head, int(state.wr_decide_copies_r.value), int(state.wr_decide_writing_r.value))
                else:
                    writer = int(state.wr_writer.value) >> cell_w
                    left = ((writer >> 1) - int(state.wr_ended.value)) % refcount_top
                    self.record("writer end", head, left, writer & 1)

    def record(self, op, head, left, writing, count=1):
        self.counts[op] += 1
        self.log.append((self.bench.cycle, head, op, left))
        where = f"cycle {self.bench.cycle}: {op} of the frame at page {head}"
        if op == "release":
            return
        if op == "init":
            # One reference per copy, drops included, and the writer's while it writes
            frames = [f for f in self.bench.frames.values() if f.head == head]
            assert frames, f"{where}: init of a frame the bench never handed over"
            frame = frames[0]
            assert (left, writing) == (frame.copies, int(frame.cut_through)), \
                f"{where}: init with {left} copies writing {writing}, want {frame.copies} {int(frame.cut_through)}"
            assert head not in self.live, f"{where}: init of a frame state that is still live"
            self.live[head] = [frame.copies, int(frame.cut_through)]
            return
        assert head in self.live, f"{where} reached a frame state that its init had not set up"
        want_left, want_writing = self.live[head]
        assert left == want_left, f"{where}: sees {left} copies left, want {want_left}"
        if op == "grant":
            return
        assert writing == want_writing, f"{where}: sees writing {writing}, want {want_writing}"
        if op == "writer end":
            assert want_writing, f"{where}: second writer end"
            self.live[head][1] = 0
        else:
            self.live[head][0] -= count
        if self.live[head] == [0, 0]:
            del self.live[head]


async def hand_over(bench, frame):
    """Hand one frame to the enqueue FIFO and return the cycle of the handover."""
    bench.pending_frame = frame
    while bench.pending_frame is not None:
        await bench.step()
    return bench.cycle - 1


async def new_frame_when_room(bench, **kwargs):
    """Step until the bench has a frame head and copy room for a new frame."""
    while True:
        frame = bench.new_frame(**kwargs)
        if frame is not None:
            return frame
        await bench.step()


@cocotb.test()
async def writer_end_after_handover(dut):
    """CE-2: a cut-through writer end in the cycle after its enqueue handover, with the enqueue FIFO backed up."""
    bench = Bench(dut, "writer_end_after_handover")
    geo = bench.geo
    rng = bench.rng
    await bench.reset()
    watch = StateWatch(bench)
    watcher = watch.start()
    bench.enqueue_on = False
    rounds = 24
    backed = 0
    waits = []
    for round_index in range(rounds):
        # Back up the enqueue FIFO with broadcast frames, each of which expands one copy per cycle
        for _ in range(rng.randint(1, 4)):
            await hand_over(bench, await new_frame_when_room(bench, dests=list(range(geo.ports)), cut_through=False))

        # Hand over a unicast or multicast cut-through frame, and raise its writer end in the next cycle
        count = rng.randint(1, geo.ports)
        frame = await new_frame_when_room(bench, dests=sorted(rng.sample(range(geo.ports), count)), cut_through=True)
        mark = len(watch.log)
        handed = await hand_over(bench, frame)
        ahead = int(dut.u_enqueue.count_r.value)
        backed += ahead > 1
        frame.end_at = bench.cycle
        while frame.end_state != "accepted":
            await bench.step()
        waits.append(bench.cycle - 1 - handed)

        # Check that the frame state took the init before the writer end
        for _ in range(20):
            if "writer end" in watch.ops_on(frame.head, mark):
                break
            await bench.step()
        ops = watch.ops_on(frame.head, mark)
        assert "writer end" in ops and "init" in ops[:ops.index("writer end")], \
            f"round {round_index}: frame-state operations of page {frame.head} in the order {ops}"
        if round_index % 6 == 5:
            await bench.drain()
            dut._log.info("round %d, cycle %d: %d of %d handovers behind a backlog, writer end taken %s cycles "
                          "after the handover, operations %s", round_index, bench.cycle, backed, round_index + 1,
                          waits[-6:], watch.counts)
        bench.enqueue_on = False
        bench.schedule_on = True
    await bench.drain()
    watch.running = False
    await watcher
    dut._log.info("done at cycle %d: %d of %d handovers behind a backlog, writer end waits %s, operations %s, %s",
                  bench.cycle, backed, rounds, waits, watch.counts, bench.stats)
    assert not watch.live, f"frame states never released: {sorted(watch.live)}"
    assert backed >= rounds // 2, f"only {backed} of {rounds} cut-through frames found the enqueue FIFO backed up"
    assert watch.counts["writer end"] == rounds, f"{watch.counts['writer end']} writer ends for {rounds} frames"


@cocotb.test()
async def refused_copy_granted_last(dut):
    """A copy that admission refused under its active writer is granted after every other copy has ended, and
    is not lone, because the frame holds cells past its cut."""
    bench = await hand_driven_bench(dut, "refused_copy_granted_last")
    geo = bench.geo
    rng = bench.rng
    bench.walk_delays = [1, 4]
    rounds = 12
    for round_index in range(rounds):
        # Hand over a cut-through frame whose last copy admission refused, and keep its writer open
        dests = sorted(rng.sample(range(geo.ports), rng.randint(2, geo.ports)))
        refused = rng.choice(dests)
        frame = await new_frame_when_room(bench, dests=dests, cut_through=True)
        frame.cut = {refused: rng.randint(1, 20)}
        await hand_over(bench, frame)
        frame.end_at = 10 ** 9

        # Let every other copy go and end
        for _ in range(200):
            for port in dests:
                queue = geo.queue_of(port, frame.class_id)
                if port != refused and bench.queues[queue] and bench.queues[queue][0] is frame and \
                        bench.walkers[port].state == "idle":
                    bench.requests[port] = frame.class_id
                    bench.aimed[port] = True
            await bench.step()
            if frame.state_ended == len(dests) - 1:
                break
        assert frame.state_ended == len(dests) - 1, f"round {round_index}: other copies did not end"

        # Grant the refused copy while its writer is still active, then end the writer
        before = bench.stats.get("refused_last_bound", 0)
        while bench.stats.get("refused_last_bound", 0) == before:
            bench.aim_at(frame)
            await bench.step()
        walker = bench.walkers[refused]
        while walker.state == "busy" and not walker.lone_seen:
            await bench.step()
        assert not frame.lone, f"round {round_index}: refused copy on port {refused} granted as lone"
        frame.end_at = bench.cycle
        await bench.drain()
        dut._log.info("round %d, cycle %d: frame to ports %s, port %s refused, granted last and not lone",
                      round_index, bench.cycle, dests, refused)
        bench.schedule_on = False
    dut._log.info("done at cycle %d: %s", bench.cycle, bench.stats)
    assert bench.stats.get("refused_last_bound", 0) == rounds


@cocotb.test()
async def grant_at_first_ready(dut):
    """CE-3: the first copy of a shared frame is granted in the first cycle its queue shows it."""
    bench = Bench(dut, "grant_at_first_ready")
    geo = bench.geo
    rng = bench.rng
    await bench.reset()
    watch = StateWatch(bench)
    watcher = watch.start()
    bench.enqueue_on = False
    bench.schedule_on = False
    rounds = 24
    at_once = 0
    for round_index in range(rounds):
        # Multicast store-and-forward or cut-through, its first copy on the lowest port of the map
        count = rng.randint(2, geo.ports)
        dests = sorted(rng.sample(range(geo.ports), count))
        port = dests[0]
        class_id = rng.randrange(geo.classes)
        queue = geo.queue_of(port, class_id)
        frame = await new_frame_when_room(bench, dests=dests, cut_through=rng.random() < 0.3)
        frame.class_id = class_id
        mark = len(watch.log)
        if frame.cut_through:
            frame.end_at = 10 ** 9

        # Sometimes queue other frames ahead in the enqueue FIFO, on other classes
        ahead = rng.randint(0, 2)
        for _ in range(ahead):
            other = await new_frame_when_room(bench, dests=list(range(geo.ports)), cut_through=False)
            other.class_id = (class_id + 1) % geo.classes
            await hand_over(bench, other)

        # Hold a request for the queue while the walker is idle, then hand the frame over
        assert not bench.queues[queue] and bench.walkers[port].state == "idle"
        bench.requests[port] = class_id
        bench.aimed[port] = True
        await hand_over(bench, frame)
        first_ready = None
        while bench.walkers[port].frame is not frame:
            if first_ready is None and int(dut.o_q_nonempty.value) >> queue & 1:
                first_ready = bench.cycle
            await bench.step()
            assert bench.cycle < WATCHDOG_CYCLES - 100, f"round {round_index}: frame never granted"
        granted = bench.walkers[port].grant_cycle
        at_once += granted == first_ready

        # Check that the frame state took the init before the grant, which saw every reference
        for _ in range(LONE_LATENCY):
            await bench.step()
        ops = watch.ops_on(frame.head, mark)
        assert ops[:2] == ["init", "grant"], f"round {round_index}: frame-state operations of page {frame.head}: {ops}"
        if frame.cut_through:
            frame.end_at = bench.cycle
        await bench.drain()
        bench.schedule_on = False
        dut._log.info("round %d: %d copies to port %d class %d, %d frames ahead, queue shown at cycle %s, "
                      "granted at %d, operations %s", round_index, count, port, class_id, ahead, first_ready,
                      granted, ops)
    watch.running = False
    await watcher
    dut._log.info("done at cycle %d: %d of %d first copies granted in the first cycle shown, operations %s, %s",
                  bench.cycle, at_once, rounds, watch.counts, bench.stats)
    assert not watch.live, f"frame states never released: {sorted(watch.live)}"
    assert at_once == rounds, f"only {at_once} of {rounds} first copies granted in the first cycle shown"


@cocotb.test()
async def enqueue_behind_grant(dut):
    """Copies enqueued back to back on one queue while its head is requested all the time."""
    bench = Bench(dut, "enqueue_behind_grant")
    geo = bench.geo
    rng = bench.rng
    await bench.reset()
    bench.enqueue_on = False
    bench.walk_delays = [1, 2]
    seen = dict(back_to_back=0, with_grant=0, held=0)
    watching = [True]

    async def watch():
        # Count the meetings that the enqueue lookup must forward or hold off
        while watching[0]:
            await FallingEdge(dut.i_clk)
            await ReadOnly()
            if not int(dut.i_rst_n.value):
                continue
            placed = int(dut.enqueue_queues.value) if int(dut.place.value) else 0
            if placed and int(dut.copy_take.value) and int(dut.copy_queues.value) == placed:
                seen["back_to_back"] += 1
            if placed & int(dut.grant_queues.value):
                seen["with_grant"] += 1
            if int(dut.enqueue_blocked.value) & int(dut.u_heads.head_ready_r.value):
                seen["held"] += 1

    watcher = cocotb.start_soon(watch())

    def aim(port, class_id):
        bench.requests[port] = class_id
        bench.aimed[port] = True

    for round_index in range(6):
        port = rng.randrange(geo.ports)
        class_id = rng.randrange(geo.classes)

        # Mostly unicast to the port, some multicast and cut-through, with short gaps, and other ports at random
        bench.schedule_on = True
        for _ in range(40):
            dests = [port]
            if rng.random() < 0.3:
                dests = sorted({port, *rng.sample(range(geo.ports), rng.randint(1, geo.ports))})
            frame = bench.new_frame(dests=dests, cut_through=rng.random() < 0.3)
            while frame is None:
                aim(port, class_id)
                await bench.step()
                frame = bench.new_frame(dests=dests, cut_through=False)
            frame.class_id = class_id
            bench.pending_frame = frame
            while bench.pending_frame is not None:
                aim(port, class_id)
                await bench.step()
            for _ in range(rng.choice([0, 0, 1, 3])):
                aim(port, class_id)
                await bench.step()
        bench.aimed[port] = False
        await bench.drain()
        dut._log.info("round %d, port %d class %d, cycle %d: %s, %s", round_index, port, class_id, bench.cycle, seen,
                      bench.stats)
    watching[0] = False
    await watcher
    dut._log.info("done at cycle %d: %s, %s", bench.cycle, seen, bench.stats)
    assert seen["back_to_back"] > 0, "no copy looked up while the copy before it was placed on the same queue"
    assert seen["with_grant"] > 0, "no copy placed on a queue in the cycle its head was granted"
    assert seen["held"] > 0, "no grant held off a lone head while a copy was placed behind it"


async def fill_queue(bench, port, class_id, count, cut_through=False, dests=None):
    """Hand over frames that each put one copy on the queue of (port, class)."""
    frames = []
    for _ in range(count):
        frame = await new_frame_when_room(bench, dests=dests or [port], cut_through=cut_through)
        frame.class_id = class_id
        await hand_over(bench, frame)
        if cut_through:
            frame.end_at = 10 ** 9
        frames.append(frame)
    return frames


async def quiet(bench, cycles):
    for _ in range(cycles):
        await bench.step()


async def drain_and_calm(bench):
    """Drain, then drop the requests that the drain left aimed."""
    await bench.drain()
    bench.schedule_on = False
    bench.enqueue_on = False
    for port in range(bench.geo.ports):
        bench.requests[port] = None
        bench.aimed[port] = False


@cocotb.test()
async def flush_idle_queue(dut):
    """A flush of an empty queue ends at once with nothing removed."""
    bench = await hand_driven_bench(dut, "flush_idle_queue")
    geo = bench.geo
    await quiet(bench, 10)
    for queue in (0, geo.queues - 1):
        start = bench.cycle
        await bench.flush(queue)
        assert bench.cycle - start <= 16, f"flush of idle queue {queue} took {bench.cycle - start} cycles"
        assert bench.flush_status >> 16 == 0
    await bench.drain()
    assert bench.returns_seen == 0


@cocotb.test()
async def flush_meets_grant(dut):
    """A flush started while the scheduler asks for the same queue: a grant before the flush takes the
    head whole, none comes after it, and every copy left is removed one a cycle."""
    bench = await hand_driven_bench(dut, "flush_meets_grant")
    geo = bench.geo
    rng = bench.rng
    grants_before = 0
    for round_index in range(8):
        port = rng.randrange(geo.ports)
        class_id = rng.randrange(geo.classes)
        queue = geo.queue_of(port, class_id)
        count = rng.randint(3, 12)
        await fill_queue(bench, port, class_id, count)
        await quiet(bench, 8)
        bench.requests[port] = class_id
        bench.aimed[port] = True
        await quiet(bench, rng.randint(0, 3))
        granted = bench.stats["grants"]
        start = bench.cycle
        await bench.flush(queue)
        bench.aimed[port] = False
        bench.requests[port] = None
        grants_before += bench.stats["grants"] - granted
        took = bench.cycle - start
        removed = bench.flush_status >> 16
        assert not bench.queues[queue], f"round {round_index}: queue {queue} not empty after the flush"
        assert took <= removed + 16, f"round {round_index}: {removed} copies took {took} cycles"
        await drain_and_calm(bench)
    dut._log.info("done at cycle %d: %d grants met a flush start, %s", bench.cycle, grants_before, bench.stats)


@cocotb.test()
async def flush_meets_enqueue(dut):
    """Copies keep arriving on the flushed queue: those in it when the flush takes effect are removed, later
    ones stay and are granted afterwards."""
    bench = await hand_driven_bench(dut, "flush_meets_enqueue")
    geo = bench.geo
    rng = bench.rng
    kept = 0
    for round_index in range(6):
        port = rng.randrange(geo.ports)
        class_id = rng.randrange(geo.classes)
        queue = geo.queue_of(port, class_id)
        await fill_queue(bench, port, class_id, rng.randint(2, 6))
        bench.flush_start = queue
        done = bench.flush_done
        while bench.flush_done == done:
            frame = bench.new_frame(dests=[port], cut_through=rng.random() < 0.3)
            if frame is not None:
                frame.class_id = class_id
                await hand_over(bench, frame)
            else:
                await bench.step()
        kept += len(bench.queues[queue])
        await drain_and_calm(bench)
    dut._log.info("done at cycle %d: %d copies enqueued during flushes kept, %s", bench.cycle, kept, bench.stats)
    assert kept > 0, "no copy arrived after a flush took effect"


@cocotb.test()
async def flush_multicast_reader(dut):
    """A flush removes some copies of a multicast frame while another copy is being read: the frame is
    released only when that walker finishes."""
    bench = await hand_driven_bench(dut, "flush_multicast_reader")
    geo = bench.geo
    rng = bench.rng
    for round_index in range(4):
        class_id = rng.randrange(geo.classes)
        dests = list(range(geo.ports))
        frames = await fill_queue(bench, 0, class_id, 1, cut_through=round_index % 2 == 1, dests=dests)
        frame = frames[0]
        await quiet(bench, 10)
        bench.hold_walkers = True
        bench.requests[0] = class_id
        bench.aimed[0] = True
        while bench.walkers[0].state != "busy":
            await bench.step()
        bench.aimed[0] = False
        for port in range(1, geo.ports):
            await bench.flush(geo.queue_of(port, class_id))
        if frame.cut_through:
            frame.end_at = bench.cycle
            while frame.end_state != "accepted":
                await bench.step()
        await quiet(bench, 30)
        assert not frame.released, f"round {round_index}: frame released while its walker reads"
        bench.hold_walkers = False
        bench.walkers[0].finish_at = bench.cycle
        await quiet(bench, 40)
        assert frame.released, f"round {round_index}: frame not released after its last reader"
        await drain_and_calm(bench)


@cocotb.test()
async def walker_cut_meets_writer_end(dut):
    """A walker ends a cut-through copy before its writer end, from well before the records take that end to
    after it. A finish raised while the walker still sees the writer cuts its copy and holds the writer end
    back until the frame state took it, the cut goes on towards admission, and the copy owes exactly one
    return: none if admission took its charges back at the cut, its charges otherwise. A finish raised
    once the notice reached the walker is an ordinary finish."""
    bench = await hand_driven_bench(dut, "walker_cut_meets_writer_end")
    geo = bench.geo
    rng = bench.rng
    bench.walker_cuts = True
    offsets = {}
    for round_index, lead in enumerate(range(-12, 10)):
        class_id = rng.randrange(geo.classes)
        port = rng.randrange(geo.ports)
        dests = [port] if round_index % 2 == 0 else sorted({port, (port + 1) % geo.ports})
        frames = await fill_queue(bench, port, class_id, 1, cut_through=True, dests=dests)
        frame = frames[0]
        await quiet(bench, 10)
        bench.hold_walkers = True
        bench.requests[port] = class_id
        bench.aimed[port] = True
        walker = bench.walkers[port]
        while walker.state != "busy" or walker.frame is not frame or not walker.lone_seen:
            await bench.step()
        bench.aimed[port] = False
        returns = bench.returns_seen
        cuts = bench.cuts_seen
        takes = len(bench.walker_cut_takes)
        frame.end_at = bench.cycle + max(lead, 0)
        bench.hold_walkers = False
        walker.finish_at = bench.cycle + max(-lead, 0)
        while frame.end_state != "accepted" or walker.state != "idle" or walker.registered is not None:
            await bench.step()
        await quiet(bench, 30)
        cut = len(bench.walker_cut_takes) - takes
        if cut:
            take = bench.walker_cut_takes[-1][0]
            offset = take - (frame.notify_cycle - 1)
            assert offset < 0, f"round {round_index}: walker cut taken {offset} cycles from the writer end"
        else:
            offset = None
        offsets[offset] = offsets.get(offset, 0) + 1
        assert bench.cuts_seen - cuts == cut, f"round {round_index}: {bench.cuts_seen - cuts} cuts sent, {cut} taken"
        assert bench.returns_seen - returns == cut, \
            f"round {round_index}: {bench.returns_seen - returns} returns for {cut} walker cuts"
        dut._log.info("round %d: writer end %+d cycles after the finish, %s", round_index, lead,
                      f"cut taken {offset} cycles before the records took the end, "
                      f"{'returned at admission' if port in frame.returned else 'returned here'}"
                      if cut else "ordinary finish")
        await drain_and_calm(bench)
    bench.walker_cuts = False
    # The records take the walker's cut a cycle after the frame state, and the writer end waits for it
    assert None in offsets and -2 in offsets and any(offset is not None and offset < -3 for offset in offsets), \
        f"walker cuts did not reach the writer end, seen {sorted(offsets.items(), key=str)}"
    assert all(not count for count in bench.expected_returns.values()), "expected returns left"


@cocotb.test()
async def flush_bound_copy(dut):
    """A flush removes a cut-through copy whose writer is still active: its charges come back once the writer
    ends, and the frame is released only after the writer and the other copies are done."""
    bench = await hand_driven_bench(dut, "flush_bound_copy")
    geo = bench.geo
    rng = bench.rng
    for round_index in range(6):
        class_id = rng.randrange(geo.classes)
        if round_index % 2 == 0:
            dests = [rng.randrange(geo.ports)]
        else:
            dests = sorted(rng.sample(range(geo.ports), min(geo.ports, 2)))
        frames = await fill_queue(bench, dests[0], class_id, 1, cut_through=True, dests=dests)
        frame = frames[0]
        await quiet(bench, 12)
        await bench.flush(geo.queue_of(dests[0], class_id))
        await quiet(bench, 20)
        assert frame.end_state == "waiting" and not frame.released, \
            f"round {round_index}: frame {frame.ident} released before its writer ended"
        returns = bench.returns_seen
        frame.end_at = bench.cycle
        await quiet(bench, 30)
        assert bench.returns_seen == returns + 1, f"round {round_index}: owed charges not returned at the end"
        assert bench.cuts_seen == round_index + 1, f"round {round_index}: {bench.cuts_seen} flush cuts sent"
        await drain_and_calm(bench)


@cocotb.test()
async def flush_meets_writer_end(dut):
    """Flush removals of a cut-through copy from a cycle well before its writer end to well after it, with
    the records taking the end in the cycle before, the cycle of and the cycle after the removal. A copy
    removed before the writer end is sent on is cut at admission and its writer end returns nothing for it,
    one removed later returns its charges with the writer end or at the removal, and each copy returns
    exactly once."""
    bench = await hand_driven_bench(dut, "flush_meets_writer_end")
    geo = bench.geo
    rng = bench.rng
    offsets = {}
    for round_index, lead in enumerate(list(range(-4, 14)) * 2):
        class_id = rng.randrange(geo.classes)
        dests = [rng.randrange(geo.ports)] if round_index % 2 == 0 else sorted(rng.sample(range(geo.ports), 2))
        frames = await fill_queue(bench, dests[0], class_id, 1, cut_through=True, dests=dests)
        frame = frames[0]
        await quiet(bench, 12)
        returns = bench.returns_seen
        cuts = bench.cuts_seen
        frame.end_at = bench.cycle + lead
        await bench.flush(geo.queue_of(dests[0], class_id))
        removal, ident = bench.last_removal
        assert ident == frame.ident, f"round {round_index}: removed frame {ident}, want {frame.ident}"
        for _ in range(200):
            if frame.notify_cycle is not None and bench.returns_seen > returns:
                break
            await bench.step()
        await quiet(bench, 20)
        # The records take the end in the cycle before its notice
        offset = removal - (frame.notify_cycle - 1)
        offsets[offset] = offsets.get(offset, 0) + 1
        cut = bench.cuts_seen - cuts
        assert bench.returns_seen == returns + 1, \
            f"round {round_index}: {bench.returns_seen - returns} returns for one removed copy"
        assert cut == int(offset <= 0), f"round {round_index}: {cut} cuts for a removal {offset} cycles from the end"
        dut._log.info("round %d: removal %+d cycles from the end taken, %s, %d cut", round_index, offset,
                      "returned at admission" if dests[0] in frame.returned else "returned here", cut)
        await drain_and_calm(bench)
    unmet = {offset for offset in (-1, 0, 1) if offset not in offsets}
    assert not unmet, f"no removal {unmet} cycles from the writer end, seen {sorted(offsets.items())}"
    assert all(not count for count in bench.expected_returns.values()), "expected returns left"


@cocotb.test()
async def flush_refused(dut):
    """A start while a flush runs is refused and changes nothing, and the next start clears the refusal."""
    bench = await hand_driven_bench(dut, "flush_refused")
    geo = bench.geo
    count = 6 if geo.variant == "formal" else 20
    await fill_queue(bench, 0, 0, count)
    await fill_queue(bench, geo.ports - 1, geo.classes - 1, 2)
    await quiet(bench, 10)
    bench.flush_start = 0
    await quiet(bench, 3)
    bench.flush_start = geo.queues - 1
    await bench.step()
    await bench.step()
    assert bench.flush_status & 3 == 3, f"second start not refused: status {bench.flush_status:#x}"
    assert bench.flushing == 0
    while bench.flushing is not None:
        await bench.step()
    assert bench.flush_status >> 16 == count and bench.flush_status & 2, \
        f"status {bench.flush_status:#x} after the first flush"
    assert len(bench.queues[geo.queues - 1]) == 2, "refused flush removed copies"
    await bench.flush(geo.queues - 1)
    assert bench.flush_status & 3 == 0 and bench.flush_status >> 16 == 2, f"status {bench.flush_status:#x}"
    await bench.drain()


@cocotb.test()
async def flush_under_load(dut):
    """A flush of a long queue while every port asks for a grant in every cycle and the enqueue never
    rests: the flush of n copies ends within 4 n + 32 cycles of its detach, and grants and enqueues go
    on around it."""
    bench = Bench(dut, "flush_under_load")
    geo = bench.geo
    rng = bench.rng
    await bench.reset()
    bench.walk_delays = [0, 1]
    bench.release_rate = 1.0
    if geo.variant != "formal":
        bench.copy_limit = 1200
    worst = None
    for round_index in range(6):
        # Fill one queue with the traffic stopped
        bench.schedule_on = False
        bench.enqueue_on = False
        port = rng.randrange(geo.ports)
        class_id = rng.randrange(geo.classes)
        queue = geo.queue_of(port, class_id)
        count = rng.randint(6, 12) if geo.variant == "formal" else rng.randint(30, 90)
        await fill_queue(bench, port, class_id, count)

        # Queue copies for every port, then load every port and the enqueue and flush under that load
        bench.enqueue_rate = 1.0
        bench.enqueue_on = True
        await quiet(bench, 20 if geo.variant == "formal" else 300)
        bench.request_rate = 1.0
        bench.schedule_on = True
        await quiet(bench, 10)
        grants = bench.stats["grants"]
        frames = bench.stats["frames"]
        bench.flush_detach = None
        await bench.flush(queue, limit=4 * geo.pages + 200)
        assert bench.flush_detach is not None, f"round {round_index}: flush of queue {queue} never detached"
        copies = bench.flush_detached
        took = bench.cycle - 1 - bench.flush_detach
        grants = bench.stats["grants"] - grants
        frames = bench.stats["frames"] - frames
        limit = 4 * copies + 32
        dut._log.info("round %d: flush of %d copies from queue %d took %d cycles after its detach (bound %d), "
                      "%.2f cycles a copy, %d grants and %d enqueued frames meanwhile",
                      round_index, copies, queue, took, limit, took / max(copies, 1), grants, frames)
        assert took <= limit, f"round {round_index}: {copies} copies took {took} cycles, bound {limit}"
        assert grants > 0 and frames > 0, f"round {round_index}: no load during the flush"
        if copies and (worst is None or took / copies > worst[0]):
            worst = (took / copies, copies, took)
        bench.request_rate = 0.3
        bench.enqueue_rate = 0.5
        await drain_and_calm(bench)
    dut._log.info("done at cycle %d: slowest flush %.2f cycles a copy (%d copies in %d cycles), %s",
                  bench.cycle, worst[0], worst[1], worst[2], bench.stats)


@cocotb.test()
async def random_traffic_with_flushes(dut):
    """Random traffic with flushes of random queues, while grants, enqueues and writer ends go on."""
    bench = Bench(dut, "random_traffic_with_flushes")
    geo = bench.geo
    rng = bench.rng
    await bench.reset()
    bench.enqueue_on = True
    bench.schedule_on = True
    flushes = 0
    for _ in range(3000):
        if bench.flushing is None and bench.flush_start is None and rng.random() < 0.02:
            busy = [q for q in range(geo.queues) if bench.queues[q]]
            bench.flush_start = rng.choice(busy) if busy and rng.random() < 0.9 else rng.randrange(geo.queues)
            flushes += 1
        await bench.step()
    while bench.flushing is not None or bench.flush_start is not None:
        await bench.step()
    await bench.drain()
    dut._log.info("done at cycle %d: %d flushes, %d returns, %s", bench.cycle, flushes, bench.returns_seen,
                  bench.stats)
    assert flushes > 10 and bench.returns_seen > 0



async def release_backlog_run(dut, name, walk_delays):
    """Hold reclaim for hundreds of cycles with short bursts in which it takes a few releases, while mostly
    multicast traffic runs, and check that every released frame is counted once and within the bound."""
    bench = Bench(dut, name)
    geo = bench.geo
    rng = bench.rng
    await bench.reset()
    bench.walk_delays = walk_delays
    bench.unicast_share = 0.1
    # Some writers end after their copies are walked, so that the writer end holds the last reference
    bench.end_delays = [0, 300, 600, 900]
    bench.request_rate = 0.8
    bench.enqueue_rate = 0.8
    seen = Counter()
    last_decision = None

    async def step():
        nonlocal last_decision
        await bench.step()
        releases = bin(int(dut.request_valid.value)).count("1")
        seen["held"] += int(dut.release_hold.value)
        seen["two_at_once"] += int(releases == 2)
        if int(dut.i_release_ready.value) == 0:
            seen["counted_while_held"] += int(dut.o_release_count_valid.value)
            seen["decided"] += releases
            if releases and last_decision == bench.cycle - 2:
                seen["back_to_back"] += 1
        if releases:
            last_decision = bench.cycle - 1

    for round_index in range(6):
        bench.release_rate = 0.0
        for _ in range(300):
            await step()
        # Take a few releases at a time, so that room comes back for a cycle or two
        for _ in range(16):
            bench.release_rate = 1.0
            for _ in range(rng.randint(1, 4)):
                await step()
            bench.release_rate = 0.0
            for _ in range(rng.randint(5, 40)):
                await step()
        dut._log.info("round %d, cycle %d: with reclaim held, %d frames counted, %d releases decided, %d decisions "
                      "in consecutive cycles; sources held for %d cycles, %d pairs of releases in one cycle; %d counts, "
                      "worst %d cycles", round_index, bench.cycle, seen["counted_while_held"], seen["decided"],
                      seen["back_to_back"], seen["held"], seen["two_at_once"], len(bench.count_latency),
                      max(bench.count_latency, default=0))
    bench.release_rate = 1.0
    await bench.drain()
    worst = max(bench.count_latency)
    dut._log.info("done at cycle %d: %d counts, %d pages, worst %d cycles from the last copy to the count "
                  "(frame, owed, counted %s), %s", bench.cycle, len(bench.count_latency), bench.counted_pages, worst,
                  bench.worst_count[1:], bench.stats)
    assert seen["counted_while_held"] >= 2 * geo.ports, \
        f"only {seen['counted_while_held']} frames counted while reclaim was held"
    assert seen["decided"] >= 40, f"only {seen['decided']} releases decided while reclaim was held"
    assert seen["back_to_back"] >= 5, f"only {seen['back_to_back']} decisions in consecutive cycles"
    assert seen["held"] > 0, f"the release unit never reached its mark: {dict(seen)}"
    assert worst <= COUNT_LIMIT, f"a count came {worst} cycles after the last copy ended, bound {COUNT_LIMIT}"


@cocotb.test()
async def release_backlog(dut):
    """Releases decided back to back while reclaim takes nothing for hundreds of cycles. Each walker ends a copy
    every 22 to 45 cycles at six ports, about the rate of minimum-size frames, and proportionally less often at
    other sizes, which keeps the frame state's operations near half of one a cycle."""
    scale = max(1, Geometry().ports) / 6
    await release_backlog_run(dut, "release_backlog", [round(d * scale) for d in (22, 25, 30, 45)])


@cocotb.test()
async def release_backlog_saturated(dut):
    """As release_backlog, but every walker ends a copy every 22 to 45 cycles whatever the port count, so that at
    twelve ports the grants and finishes of multicast copies ask for about one frame-state operation a cycle."""
    await release_backlog_run(dut, "release_backlog_saturated", [22, 25, 30, 45])
