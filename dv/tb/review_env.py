# Environment additions for the design-review tests

from dataclasses import dataclass

import cocotb

from model.geometry import BEAT_BYTES, CELL_BYTES, LAST_KEEPS, LEN_W, NUM_CLASSES, STREAM_W, cells_of, queue_of, \
    unpack_tx_user
from model.mmu import Delivery, MmuModel

from .env import TopEnv
from .scheduler import Scheduler

# Gap in cycles under which a freed page taken again counts as immediate reuse
REUSE_WINDOW = 64

# Cycles after a copy's last beat in which its finish may still be on its way to the frame state
FINISH_MARGIN = 64


class ReviewScheduler(Scheduler):
    """The shared scheduler, with ports that can be held without requests."""

    held = frozenset()

    def hold(self, ports):
        self.held = frozenset(ports)

    def release(self, ports):
        self.held = self.held - set(ports)

    def _choose(self, port, cycle, nonempty):
        if port in self.held:
            return None
        return super()._choose(port, cycle, nonempty)


@dataclass
class Walk:
    port: int
    cycle: int
    head: int
    length: int
    stream: int
    src: int
    class_id: int
    scheduled: bool
    bound: bool


class PageMonitor:
    """Follows page events on the observation nets, with a read-after-write check and reuse counts."""

    def __init__(self, env):
        self.env = env
        self.top = env.top
        geometry = env.geometry
        self.ports = geometry.num_ports
        self.index_w = (geometry.pages_per_bank - 1).bit_length()
        self.page_w = (geometry.num_banks - 1).bit_length() + self.index_w
        self.port_w = (geometry.num_ports - 1).bit_length()
        self.sources = len(self.top.free_valid)
        self.walks = []
        self.walk_listeners = []
        self.written = {}
        self.freed = {}
        self.read_gaps = []
        self.reuse = {"walker": 0, "reclaim": 0, "walker_in_flight": 0}
        self.reuse_pages = []
        self.events = {"allocs": 0, "frees": 0, "writes": 0, "reads": 0}
        self.frees_by_source = [0] * self.sources
        self.free_log = []
        self.read_log = []
        self.alloc_log = []

    def reset(self):
        # Pages written before a core reset are free afterwards
        self.written.clear()
        self.freed.clear()

    def source_kind(self, source):
        return "walker" if source < self.ports else "reclaim"

    def _walk(self, port, value, width):
        # Copy fields from the top bits and walk fields from the bottom, leaving out the flags between them
        top = width - self.page_w
        walk = Walk(
            port=port,
            cycle=self.env.cycle(),
            bound=bool(value & 1),
            scheduled=bool(value >> 1 & 1),
            class_id=value >> 2 & (NUM_CLASSES - 1),
            head=value >> top & ((1 << self.page_w) - 1),
            length=value >> (top - LEN_W) & ((1 << LEN_W) - 1),
            stream=value >> (top - LEN_W - STREAM_W) & ((1 << STREAM_W) - 1),
            src=value >> (top - LEN_W - STREAM_W - self.port_w) & ((1 << self.port_w) - 1),
        )
        self.walks.append(walk)
        for listener in self.walk_listeners:
            listener(walk)

    async def run(self):
        top = self.top
        dut = self.env.dut
        page_w = self.page_w
        page_mask = (1 << page_w) - 1
        index_mask = (1 << self.index_w) - 1
        walk_w = len(top.walk) // self.ports
        walk_mask = (1 << walk_w) - 1
        while True:
            await self.env.edge
            if not dut.i_rst_n.value:
                continue
            cycle = self.env.cycle()

            # Allocation first, so the write of the same edge finds the page fresh
            if top.alloc_valid.value:
                bank = int(top.alloc_bank.value)
                page = bank << self.index_w | (int(top.alloc_index.value) >> (self.index_w * bank) & index_mask)
                self.events["allocs"] += 1
                self.alloc_log.append((cycle, page))
                self.written.pop(page, None)
                last = self.freed.pop(page, None)
                if last is not None and cycle - last[1] <= REUSE_WINDOW:
                    kind = self.source_kind(last[0])
                    self.reuse[kind] += 1
                    if kind == "walker" and self.env.model.grants[last[0]]:
                        self.reuse["walker_in_flight"] += 1
                        self.reuse_pages.append((page, last[0], last[1], cycle))

            # Frees taken at this edge
            taken = int(top.free_valid.value) & int(top.free_ready.value)
            if taken:
                pages = int(top.free_page.value)
                for source in range(self.sources):
                    if taken >> source & 1:
                        page = pages >> (page_w * source) & page_mask
                        self.events["frees"] += 1
                        self.frees_by_source[source] += 1
                        self.free_log.append((cycle, source, page))
                        self.freed[page] = (source, cycle)
                        self.written.pop(page, None)

            # Data write, then walker reads that must find their page written at an earlier edge
            if top.bank_write_valid.value:
                page = int(top.bank_write_page.value)
                self.events["writes"] += 1
                self.written[page] = cycle
            reads = int(top.read_valid.value) & int(top.read_ready.value)
            if reads:
                pages = int(top.read_page.value)
                for port in range(self.ports):
                    if reads >> port & 1:
                        page = pages >> (page_w * port) & page_mask
                        self.events["reads"] += 1
                        written = self.written.get(page)
                        if written is None or written >= cycle:
                            self.env.fail(f"cycle {cycle}: port {port} walker reads page 0x{page:x} before its "
                                          f"data write (written at {written})")
                        self.read_gaps.append((port, cycle - written, page))
                        self.read_log.append((cycle, port, page))

            # Granted copies handed to the walkers
            walks = int(top.walk_valid.value)
            if walks:
                value = int(top.walk.value)
                for port in range(self.ports):
                    if walks >> port & 1:
                        self._walk(port, value >> (walk_w * port) & walk_mask, walk_w)


class ReviewModel(MmuModel):
    """The shared model, with copies whose chain an injected link error breaks."""

    broken = None

    def break_chain(self, stream, cells, copies):
        # The copies of this frame can read the data of the given number of cells and no more
        if self.broken is None:
            self.broken = {}
        self.broken[stream] = [cells, copies]

    def tx_frame(self, port, tdata, tkeep, tuser, first_cycle, last_cycle):
        stream, class_id, _ = unpack_tx_user(tuser[0])
        if stream not in (self.broken or {}):
            return super().tx_frame(port, tdata, tkeep, tuser, first_cycle, last_cycle)

        # Forget the frame after its last copy, because stream IDs come round again
        cells = self.broken[stream][0]
        self.broken[stream][1] -= 1
        if not self.broken[stream][1]:
            del self.broken[stream]

        # Beats before the last are a prefix of the frame, the last beat ends with abort and is not compared
        where = f"egress port {port} frame of stream 0x{stream:03x} with a broken chain, ending at cycle {last_cycle}"
        if not self.grants[port]:
            self.fail(f"{where}: no grant outstanding")
        grant = self.grants[port].popleft()
        beats = (len(tdata) + BEAT_BYTES - 1) // BEAT_BYTES
        prefix = bytearray()
        for beat in range(beats - 1):
            lanes = range(beat * BEAT_BYTES, (beat + 1) * BEAT_BYTES)
            if any(not tkeep[lane] for lane in lanes):
                self.fail(f"{where}: tkeep not all ones on beat {beat} of {beats}")
            prefix += bytes(tdata[lane] for lane in lanes)
        last_keep = sum(tkeep[lane] << (lane % BEAT_BYTES) for lane in range((beats - 1) * BEAT_BYTES, len(tdata)))
        ends = [unpack_tx_user(value)[2] for value in tuser]
        if last_keep not in LAST_KEEPS:
            self.fail(f"{where}: tkeep 0x{last_keep:02x} on the last beat")
        if not ends[-1]:
            self.fail(f"{where}: last beat without abort")
        if any(ends[: -BEAT_BYTES]):
            self.fail(f"{where}: abort before the last beat")
        queue = self.queues[queue_of(port, class_id)]
        copy = next((copies[0] for copies in queue.values() if copies and copies[0].frame.user.stream == stream), None)
        if copy is None:
            self.fail(f"{where}: the frame is not at the head of queue ({port}, {class_id})")
        if bytes(prefix) != copy.frame.data[: len(prefix)] or len(prefix) > cells * CELL_BYTES:
            self.fail(f"{where}: {len(prefix)} bytes before the last beat are not a prefix of the frame within its "
                      f"first {cells} cells")
        queue[copy.frame.src].popleft()
        copy.delivered = True
        self.sent[copy.queue] += 1
        # The walker may have read every cell up to the broken link, more than it sent
        self._copy_ended(copy, last_cycle, cells)
        delivery = Delivery(copy, grant, first_cycle, last_cycle)
        self.deliveries.append(delivery)
        self.bump("delivered")
        self.bump("delivered_broken")
        return delivery


class LinkMemory:
    """Test access to the link memory macros, by bank and index, for snapshots and error injection."""

    def __init__(self, env):
        self.env = env
        self.banks = [env.top.u_link.g_bank[bank].u_bank.u_sram.mem for bank in range(env.geometry.num_banks)]

    def snapshot(self):
        return [[int(entry.value) for entry in memory] for memory in self.banks]

    def flip_two(self, bank, index):
        entry = self.banks[bank][index]
        before = int(entry.value)
        entry.value = before ^ 0b11
        return before


class ReviewEnv(TopEnv):
    """The shared environment with a holding scheduler, the page monitor and the broken-chain model."""

    def __init__(self, dut, seed=None, watchdog=None):
        super().__init__(dut, seed=seed, watchdog=watchdog)

        # Retype the running scheduler and the model in place, because the base constructor has started their users
        self.scheduler.__class__ = ReviewScheduler
        self.model.__class__ = ReviewModel
        self.pages = PageMonitor(self)
        cocotb.start_soon(self.pages.run())

    async def drain_leaving(self, low, high, limit=20000):
        """Drain as the shared environment does, with between low and high pages left allocated at the end."""
        self.scheduler.enabled = True
        await self.wait_for(self.sources_idle, limit, "ingress sources idle")
        await self.wait_for(self.settled, limit, "every predicted copy sent")
        await self.wait_settled(limit)
        self.flush_sinks()
        self.model.check_idle()
        pages = self.geometry.num_pages
        await self.wait_for(lambda: self.free_count() >= pages - high, 4000, f"free_count at {pages - high}")
        await self.cycles(400)
        allocated = pages - self.free_count()
        if not low <= allocated <= high:
            self.fail(f"{allocated} pages left allocated when idle, expected {low} to {high}")
        self.log.info("drained at cycle %d with %d pages allocated: %s", self.cycle(), allocated, self.model.stats)
        return allocated

    async def core_reset(self, cycles=8):
        self.pages.reset()
        await super().core_reset(cycles)

    def report_pages(self, label):
        pages = self.pages
        close = sorted(gap for _, gap, _ in pages.read_gaps)
        self.log.info("%s: page events %s, immediate reuse of freed pages %s", label, pages.events, pages.reuse)
        if close:
            self.log.info("%s: data write to walker read of the same page, min %d, median %d cycles", label,
                          close[0], close[len(close) // 2])

    async def wait_delivered(self, count_of, target, limit, what):
        await self.wait_for(lambda: count_of() >= target, limit, what, step=8)


def last_reads(pages, port):
    """Cycle of the last data read of each walk of a port, splitting the port's reads at each next head page."""
    walks = [walk for walk in pages.walks if walk.port == port]
    last = [None] * len(walks)
    current = -1
    for cycle, reader, page in pages.read_log:
        if reader != port:
            continue
        if current + 1 < len(walks) and page == walks[current + 1].head:
            current += 1
        if current >= 0:
            last[current] = cycle
    return walks, last


def walker_free_bounds(env, since):
    """Pages each walker may free for the copies granted since a cycle, from the lone rule at the grant.

    A copy is lone when no other copy of its frame is queued or being sent at its grant. A copy counts as sent
    from its last data read at the earliest and from its last beat, with a margin for the finish to arrive, at the
    latest, and either outcome is accepted in between. The writer does not count. A lone walker frees every page
    of its frame but the head, and may free the head too, because the rules leave open which unit frees it at the
    release.
    """
    ports = env.geometry.num_ports
    by_frame = {}
    read_done = {}
    for port in range(ports):
        deliveries = [d for d in env.model.deliveries if d.copy.port == port]
        walks, last = last_reads(env.pages, port)
        if len(walks) != len(deliveries):
            env.fail(f"port {port}: {len(walks)} walks for {len(deliveries)} frames sent")
        for delivery, done in zip(sorted(deliveries, key=lambda d: d.grant.cycle), last):
            read_done[id(delivery)] = delivery.last_cycle if done is None else done
            by_frame.setdefault(id(delivery.copy.frame), []).append(delivery)

    bounds = [[0, 0] for _ in range(ports)]
    for delivery in env.model.deliveries:
        grant = delivery.grant.cycle
        if grant < since:
            continue
        frame = delivery.copy.frame
        others = [other for other in by_frame[id(frame)] if other is not delivery]
        pages = cells_of(len(delivery.copy.expected))
        if len(others) + 1 < len(frame.copies):
            bounds[delivery.copy.port][1] += pages
        elif all(other.last_cycle + FINISH_MARGIN < grant for other in others):
            bounds[delivery.copy.port][0] += pages - 1
            bounds[delivery.copy.port][1] += pages
        elif not any(other.grant.cycle > grant or read_done[id(other)] >= grant for other in others):
            bounds[delivery.copy.port][1] += pages
    return bounds
