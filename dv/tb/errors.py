# Link errors, leak sweep and free-list rebuild at the top level

import cocotb
from cocotb.triggers import First, RisingEdge, Timer

from model.geometry import BEATS_PER_CELL, CELL_BYTES
from model.pages import KIND_NULL_WRITE, Injection
from unit.secded.secded_model import decode, encode

from .admission import hold_ports, register, registers
from .regs import IRQ_BITS
from .env import CLOCK_PS
from .review_env import LinkMemory, ReviewEnv
from .traffic import GREEN, YELLOW

COUNTER_DELAY = 600
SWEEP_LIMIT = 40_000
SOURCE_HOLD = 200

# The link value of a null link, which is also page 0
NULL_PAGE = 0


def irq_mask(*names):
    return sum(1 << IRQ_BITS.index(name) for name in names)


def irq_names(word):
    return {name for bit, name in enumerate(IRQ_BITS) if word >> bit & 1}


class ErrorsEnv(ReviewEnv):
    """The review environment with the page ledger fed from the page monitor and a register layer."""

    def __init__(self, dut, seed=None, watchdog=None):
        super().__init__(dut, seed=seed, watchdog=watchdog)
        self.ledger = self.model.pages
        self.regs = registers(self)
        self.alloc_mark = 0
        self.free_mark = 0
        self.deferred = []
        cocotb.start_soon(self._follow())

    async def _follow(self):
        while True:
            await self.cycles(256)
            self.catch_up()

    def catch_up(self):
        """Hand the page events logged since the last call to the ledger, in edge order."""
        monitor = self.pages
        allocs = monitor.alloc_log[self.alloc_mark:]
        frees = monitor.free_log[self.free_mark:]
        self.alloc_mark += len(allocs)
        self.free_mark += len(frees)
        events = [(cycle, 0, page, None) for cycle, page in allocs]
        events += [(cycle, 1, page, source) for cycle, source, page in frees]
        for cycle, order, page, source in sorted(events, key=lambda event: (event[0], event[1])):
            if order == 0:
                self.ledger.alloc(page, cycle)
            else:
                self.ledger.free(page, source, cycle)

    async def core_reset(self, cycles=8):
        self.catch_up()
        await super().core_reset(cycles)
        self.alloc_mark = len(self.pages.alloc_log)
        self.free_mark = len(self.pages.free_log)

    def defer(self, message):
        self.log.error("%s (the test goes on and fails at its end)", message)
        self.deferred.append(message)

    def finish(self):
        if self.deferred:
            self.fail(f"{len(self.deferred)} checks failed during the test, first: {self.deferred[0]}")
        self.log.info("every check passed")

    # Registers by name
    async def read(self, name, index=0):
        return await register(self, name, index)

    async def write(self, name, value, index=0):
        await register(self, name, index, value)

    async def fields(self, name, index=0):
        return self.regs.map.decode(name, await self.read(name, index))

    async def setting(self, name, value):
        """Write one shadow setting outside admission and commit it."""
        await self.write(name, value)
        status = await self.regs.commit()
        if status & (1 << 2):
            self.fail(f"commit of {name} = 0x{value:x} refused, COMMIT_STATUS 0x{status:08x}")

        # A checked commit applies at a cell boundary within 256 cycles
        start = self.cycle()
        while (active := await self.read("ACTIVE_" + name)) != value:
            if self.cycle() - start > 512:
                self.fail(f"ACTIVE_{name} reads 0x{active:x} 512 cycles after committing 0x{value:x}")
            await self.cycles(32)
        self.log.info("%s set to %d", name, value)

    async def irqs(self):
        return irq_names(await self.read("IRQ_STATUS"))

    async def clear_irqs(self):
        await self.write("IRQ_STATUS", (1 << len(IRQ_BITS)) - 1)

    async def expect_irqs(self, wanted, absent=()):
        seen = await self.irqs()
        missing = set(wanted) - seen
        unwanted = seen & set(absent)
        if missing or unwanted:
            self.fail(f"IRQ_STATUS shows {sorted(seen)}: missing {sorted(missing)}, unexpected {sorted(unwanted)}")
        return seen

    async def counter(self, name, index=0):
        return await self.read(name, index)

    async def expect_counter(self, name, expected, index=0):
        value = await self.read(name, index)
        if value != expected:
            self.fail(f"{name}[{index}] reads {value}, expected {expected}")
        return value

    # Page fault and audit state, which no test here may change
    async def check_clean(self, label):
        faults = await self.fields("PAGE_FAULTS")
        capture = await self.fields("PAGE_CAPTURE")
        audit = await self.fields("AUDIT_STATUS")
        seen = await self.irqs()
        bad = seen & {"DOUBLE_ALLOC", "DOUBLE_FREE", "AUDIT_MISMATCH"}
        self.log.info("%s: PAGE_FAULTS %s, PAGE_CAPTURE valid %d, AUDIT_STATUS.MISMATCH %d", label, faults,
                      capture["VALID"], audit["MISMATCH"])
        if faults["ALLOC"] or faults["FREE"] or capture["VALID"] or audit["MISMATCH"] or bad:
            self.fail(f"{label}: page faults {faults}, capture {capture}, audit {audit}, interrupts {sorted(bad)}")

    async def check_pages(self, label, leaked):
        """With the traffic quiet, the free count, the audit count and the shared use show exactly the leaked pages."""
        await self.cycles(COUNTER_DELAY)
        self.catch_up()
        total = self.geometry.num_pages
        ledger = len(self.ledger.allocated)
        free = self.free_count()
        free_pages = await self.read("FREE_PAGES")
        allocated = await self.read("AUDIT_ALLOCATED")
        shared = await self.read("SHARED_USE")
        uncharged = await self.read("UNCHARGED_PAGES")
        self.log.info("%s: %d leaked, ledger %d allocated, free_count %d, FREE_PAGES %d, AUDIT_ALLOCATED %d, "
                      "SHARED_USE %d, UNCHARGED_PAGES %d", label, leaked, ledger, free, free_pages, allocated,
                      shared, uncharged)
        wrong = []
        if ledger != leaked:
            wrong.append(f"ledger holds {ledger} allocated pages")
        if free != total - leaked or free_pages != total - leaked:
            wrong.append(f"free_count {free} and FREE_PAGES {free_pages} against {total - leaked}")
        if allocated != leaked:
            wrong.append(f"AUDIT_ALLOCATED {allocated}")
        if shared != leaked or uncharged != leaked:
            # Carry on, so the rest of the case still runs, and fail at the end
            self.defer(f"{label}: with {leaked} pages leaked, SHARED_USE {shared} and UNCHARGED_PAGES {uncharged}")
        if wrong:
            self.fail(f"{label}: with {leaked} pages leaked, " + ", ".join(wrong))
        await self.check_clean(label)

    # Error injection
    async def arm(self, injection):
        await self.write("LINK_CAPTURE", 0)
        await self.write("LINK_INJECT", injection.word())
        injection.armed = self.cycle()
        self.log.info("armed a %s at cycle %d", injection.describe(), injection.armed)

    async def wait_fired(self, injection, limit=20_000):
        start = self.cycle()
        while (await self.read("LINK_INJECT")) >> 31:
            if self.cycle() - start > limit:
                self.fail(f"LINK_INJECT.ARM still set {limit} cycles after arming a {injection.describe()}")
            await self.cycles(32)
        injection.fired = self.cycle()
        self.log.info("%s written by cycle %d", injection.describe(), injection.fired)

    async def expect_capture(self, page, kind, uncorrectable):
        capture = await self.fields("LINK_CAPTURE")
        expected = {"PAGE": page, "KIND": kind, "UNCORRECTABLE": int(uncorrectable), "VALID": 1}
        if capture != expected:
            self.fail(f"LINK_CAPTURE {capture}, expected {expected}")
        return capture

    # Frames stopped in mid-stream
    async def send_held_at(self, spec, cells, limit=5_000):
        """Send a frame and stop its source once the given number of cells has been taken.

        The pause takes effect at the next edge, so at most one beat of the next cell is taken, which leaves that
        cell incomplete.
        """
        source = self.sources[spec.src]
        beats = cells * BEATS_PER_CELL
        self.send(spec)
        waited = 0
        while True:
            await self.edge
            frame = self.model.rx[spec.src]
            if frame is not None and frame.user.stream == spec.stream and frame.beats >= beats:
                source.pause = True
                break
            waited += 1
            if waited > limit:
                self.fail(f"frame of stream 0x{spec.stream:03x} did not reach cell {cells}")
        await self.cycles(SOURCE_HOLD)
        frame = self.model.rx[spec.src]
        self.log.info("frame of stream 0x%03x stopped after %d beats", spec.stream, frame.beats if frame else -1)

    def resume(self, spec):
        self.sources[spec.src].pause = False

    async def injected_frame(self, src, destinations, cells, at, double=True, class_id=0, held=()):
        """Send a frame whose link at cell ``at`` is written with an error, and keep it on its queues.

        The frame stops after cell ``at`` is stored, the injection is armed for the next chain write, and the frame
        goes on, so the corrupted write is the link of that cell. No other frame may be in the block. Ports in
        ``held`` stay held as well.
        """
        hold_ports(self, list(held) + list(destinations))
        spec = self.forwarding.frame(src, sum(1 << port for port in destinations), cells * CELL_BYTES - 21,
                                     class_id=class_id)
        mark = len(self.pages.alloc_log)
        await self.send_held_at(spec, at + 1)
        stored = [page for _, page in self.pages.alloc_log[mark:]]
        if len(stored) != at + 1:
            self.fail(f"{len(stored)} pages allocated for the first {at + 1} cells of the frame")
        injection = Injection("chain", double, page=stored[at])
        await self.arm(injection)
        self.resume(spec)
        await self.wait_for(self.sources_idle, 5_000, "frame sent")
        await self.wait_fired(injection)
        await self.cycles(SOURCE_HOLD)
        pages = [page for _, page in self.pages.alloc_log[mark:]]
        if len(pages) != cells:
            self.fail(f"{len(pages)} pages allocated for a frame of {cells} cells")
        injection.corrupted = pages[at]
        self.catch_up()
        frame = None
        if double:
            self.model.break_chain(spec.stream, at + 1, len(destinations))
            frame = self.ledger.break_frame(pages, at, len(destinations))
        self.log.info("frame of stream 0x%03x from port %d to %s in pages %s, link of cell %d (page 0x%x) written "
                      "with a %s error", spec.stream, src, destinations, [hex(page) for page in pages], at, pages[at],
                      "double-bit" if double else "single-bit")
        return spec, pages, frame

    async def release(self, destinations, held=(), limit=30_000):
        """Let the walkers of the held copies go, all at once, and wait until they are sent."""
        before = self.model.stats.get("delivered", 0)
        hold_ports(self, list(held))
        await self.wait_for(lambda: self.model.stats.get("delivered", 0) >= before + len(destinations), limit,
                            "held copies sent")
        await self.cycles(2_000)
        self.catch_up()

    async def release_broken(self, frame, destinations, held=(), limit=30_000):
        """Release the copies of a broken frame and return the pages it leaves for the sweep."""
        await self.release(destinations, held, limit)
        leaked = self.ledger.settle(frame, self.cycle())
        # The walker of an unshared frame may free the head itself, otherwise reclaim does
        source = self.ledger.head_freed_by(frame)
        allowed = ("walker", "reclaim") if frame.lone else ("reclaim",)
        if source not in allowed:
            self.defer(f"head page 0x{frame.pages[0]:x} of a broken {'lone' if frame.lone else 'shared'} frame freed "
                       f"by {source or 'nobody'}, not by {' or '.join(allowed)}")
        self.log.info("broken frame released, %d of its %d pages left for the sweep: %s", len(leaked),
                      len(frame.pages), sorted(hex(page) for page in leaked))
        return leaked

    # Leak sweep
    async def sweep(self, label, blocked=False, limit=SWEEP_LIMIT):
        """Start a sweep, wait for its end and check it against the ledger. Return SWEEP_STATUS."""
        self.catch_up()
        record = self.ledger.sweep_start(self.cycle())
        await self.write("SWEEP_CTRL", 1)
        status = await self.fields("SWEEP_STATUS")
        start = self.cycle()
        self.log.info("%s: sweep from epoch %d started at cycle %d, %d leaked pages of that epoch expected, "
                      "status %s", label, record.old_epoch, start, len(record.expected), status)
        while status["BUSY"]:
            if self.cycle() - start > limit:
                self.fail(f"{label}: sweep still busy after {limit} cycles")
            await self.cycles(128)
            status = await self.fields("SWEEP_STATUS")
        await self.cycles(64)
        self.catch_up()
        if bool(status["BLOCKED"]) != blocked or bool(status["DONE"]) == blocked:
            self.fail(f"{label}: sweep ended with status {status}, expected {'blocked' if blocked else 'done'}")

        # The specification does not say whether a blocked sweep keeps the flipped epoch, so follow the design there
        if blocked and status["EPOCH"] == record.old_epoch:
            self.log.info("%s: the blocked sweep returned to epoch %d", label, record.old_epoch)
            self.ledger.epoch = record.old_epoch
        self.ledger.sweep_end(self.cycle(), blocked)
        if status["EPOCH"] != self.ledger.epoch:
            self.fail(f"{label}: SWEEP_STATUS.EPOCH {status['EPOCH']}, expected {self.ledger.epoch}")
        if not blocked and status["FREED"] != len(record.freed):
            self.fail(f"{label}: SWEEP_STATUS.FREED {status['FREED']}, {len(record.freed)} sweep frees seen")
        epoch = (await self.fields("STATUS"))["EPOCH"]
        if epoch != self.ledger.epoch:
            self.fail(f"{label}: STATUS.EPOCH {epoch}, expected {self.ledger.epoch}")
        await self.expect_irqs(["SWEEP_BLOCKED" if blocked else "SWEEP_DONE"])
        await self.write("IRQ_STATUS", irq_mask("SWEEP_BLOCKED", "SWEEP_DONE"))
        self.log.info("%s: sweep %s after %d cycles, %d pages freed", label, "blocked" if blocked else "done",
                      self.cycle() - start, len(record.freed))
        return status


    # Interrupt line
    async def wait_irq(self, limit, what):
        """Wait until o_irq is high and return the cycle it was seen."""
        if not self._irq_high():
            await First(RisingEdge(self.dut.o_irq), Timer(limit * CLOCK_PS, unit="ps"))
            if not self._irq_high():
                self.fail(f"{what}: o_irq not raised within {limit} cycles")
        return self.cycle()

    def _irq_high(self):
        value = self.dut.o_irq.value
        return value.is_resolvable and int(value) == 1

    def link_accesses(self, kind):
        return self.counters()["links"][kind]

    # Traffic
    def random_frames(self, count, ports=None, destinations=None, multicast=0.3, longest=1500, cut_through=0.3):
        rng = self.rng
        ports = list(ports if ports is not None else range(self.geometry.num_ports))
        destinations = list(destinations if destinations is not None else range(self.geometry.num_ports))
        for _ in range(count):
            src = rng.choice(ports)
            if rng.random() < multicast and len(destinations) > 1:
                port_map = sum(1 << port for port in rng.sample(destinations, rng.randint(2, len(destinations))))
            else:
                port_map = 1 << rng.choice(destinations)
            self.send(self.forwarding.frame(src, port_map, rng.randint(1, longest), class_id=rng.randrange(6),
                                            color=rng.choice([GREEN, GREEN, YELLOW]),
                                            cut_through=rng.random() < cut_through))

    def background(self, gap, **options):
        """Start a stream of random frames, one every ``gap`` cycles on average, and return its stop function."""
        running = [True]

        async def run():
            while running[0]:
                self.random_frames(1, **options)
                await self.cycles(self.rng.randint(1, 2 * gap))

        cocotb.start_soon(run())

        def stop():
            running[0] = False

        return stop


class FaultWatch:
    """Keeps the live pages from the observation nets as the page audit should, and records every allocation
    of a live page at the edge of ``alloc_valid`` and every free of a free page at the edge its source's slot takes
    it.

    The allocator checks a free later, at its grant, one a cycle, and no observation net shows that grant. A
    recorded cycle of a double free is therefore the slot's take, not the cycle of the fault.
    """

    def __init__(self, env):
        self.env = env
        geometry = env.geometry
        self.index_w = (geometry.pages_per_bank - 1).bit_length()
        self.page_w = (geometry.num_banks - 1).bit_length() + self.index_w
        self.sources = len(env.top.free_valid)
        self.live = set()
        self.ever = set()
        self.double_allocs = []
        self.double_frees = []
        cocotb.start_soon(self._run())

    def bank_of(self, page):
        return page >> self.index_w

    def index_of(self, page):
        return page & ((1 << self.index_w) - 1)

    def reset(self):
        self.live.clear()
        self.ever.clear()

    def faults(self):
        """Every fault in the order the nets showed it, as (cycle, free, page), double allocations first within an
        edge."""
        events = [(cycle, 0, page) for cycle, page in self.double_allocs]
        events += [(cycle, 1, page) for cycle, _, page in self.double_frees]
        return sorted(events)

    def taken_together(self):
        """Edges at which the nets showed more than one fault, with their count.

        Several free slots can take a double free at one edge, but the allocator checks them in different cycles.
        """
        counts = {}
        for cycle, _, _ in self.faults():
            counts[cycle] = counts.get(cycle, 0) + 1
        return {cycle: count for cycle, count in counts.items() if count > 1}

    async def _run(self):
        env = self.env
        top = env.top
        page_mask = (1 << self.page_w) - 1
        index_mask = (1 << self.index_w) - 1
        while True:
            await env.edge
            if not env.core_running():
                self.reset()
                continue
            cycle = env.cycle()
            if top.alloc_valid.value.is_resolvable and int(top.alloc_valid.value):
                bank = int(top.alloc_bank.value)
                page = bank << self.index_w | (int(top.alloc_index.value) >> (self.index_w * bank) & index_mask)
                if page in self.live:
                    self.double_allocs.append((cycle, page))
                else:
                    self.live.add(page)
                    self.ever.add(page)
            ready = top.free_ready.value
            valid = top.free_valid.value
            if not (ready.is_resolvable and valid.is_resolvable):
                continue
            taken = int(valid) & int(ready)
            if taken:
                pages = int(top.free_page.value)
                for source in range(self.sources):
                    if taken >> source & 1:
                        page = pages >> (self.page_w * source) & page_mask
                        if page in self.live:
                            self.live.discard(page)
                        else:
                            self.double_frees.append((cycle, source, page))


class BumpWatch:
    """Counts the pages that leave each bank's bump region, from its null link writes, since the bank last woke.

    A bank starts with every page in its bump region after a core reset and after a wake, so the count starts
    again at either. A bank that gives more pages from its bump region than it has is recorded as an error.
    """

    def __init__(self, env):
        self.env = env
        self.banks = env.geometry.num_banks
        self.pages_per_bank = env.geometry.pages_per_bank
        self.taken = [0] * self.banks
        self.wakes = [0] * self.banks
        self.excess = []
        self.awake = 0
        cocotb.start_soon(self._run())

    def never_used(self, bank):
        """Pages of the bank still in its bump region."""
        return self.pages_per_bank - self.taken[bank] if self.awake >> bank & 1 else self.pages_per_bank

    def banks_with_never_used(self):
        return {bank: self.never_used(bank) for bank in range(self.banks) if self.never_used(bank)}

    async def _run(self):
        env = self.env
        top = env.top
        kind_mask = (1 << 3) - 1
        while True:
            await env.edge
            awake = top.bank_awake.value
            valid = top.link_access_valid.value
            if not env.core_running() or not (awake.is_resolvable and valid.is_resolvable):
                self.taken = [0] * self.banks
                self.awake = 0
                continue

            # Start again at a wake
            awake = int(awake)
            woke = awake & ~self.awake
            for bank in range(self.banks):
                if woke >> bank & 1:
                    self.taken[bank] = 0
                    self.wakes[bank] += 1
            self.awake = awake

            # Count null writes
            valid = int(valid)
            if not valid:
                continue
            kinds = int(top.link_access_kind.value)
            for bank in range(self.banks):
                if valid >> bank & 1 and kinds >> (3 * bank) & kind_mask == KIND_NULL_WRITE:
                    self.taken[bank] += 1
                    if self.taken[bank] > self.pages_per_bank:
                        self.excess.append((env.cycle(), bank))


class LinkEntries:
    """Writes link entries by page: a valid codeword with a chosen next page, or two bits flipped."""

    def __init__(self, env):
        self.memory = LinkMemory(env)
        self.index_w = (env.geometry.pages_per_bank - 1).bit_length()
        self.page_w = (env.geometry.num_banks - 1).bit_length() + self.index_w

    def _entry(self, page):
        return self.memory.banks[page >> self.index_w][page & ((1 << self.index_w) - 1)]

    def read(self, page):
        """Return (next, corrected, uncorrectable) of a page's stored entry."""
        word = int(self._entry(page).value)
        return decode(word & ((1 << self.page_w) - 1), word >> self.page_w, self.page_w)

    def point(self, page, following):
        self._entry(page).value = encode(following, self.page_w) << self.page_w | following

    def break_two(self, page):
        entry = self._entry(page)
        entry.value = int(entry.value) ^ 0b11


def stop_page_checks(env):
    """Turn off the testbench's page invariants until the next core reset, for faults made on purpose.

    The checker counts the edges of the first core reset and checks only once it has seen them, so clearing that
    count holds it off. A core reset counts them again.
    """
    env.checker.reset_edges_r.value = 0
    env.log.info("testbench page checks off until the next core reset, for injected page faults")


def list_paths(watch, links, bank):
    """Paths through the free pages of a bank that follow their link entries, longest first.

    A free list is threaded through the link entries of its pages, so the longest such path runs down a list.
    Pages taken into a free-page cache keep the link they had on the list, so a path can start with them.
    A null link reads as page 0, so page 0 is left out. Otherwise the null link at a list's tail would lead on
    into the list that holds page 0, and a path would join two lists.
    """
    free = {page for page in watch.ever - watch.live if watch.bank_of(page) == bank and page != NULL_PAGE}
    following = {}
    for page in free:
        target, _, uncorrectable = links.read(page)
        if not uncorrectable and target in free and target != page:
            following[page] = target
    pointed = set(following.values())
    paths = []
    for start in sorted(page for page in following if page not in pointed):
        path = [start]
        seen = {start}
        while path[-1] in following and following[path[-1]] not in seen:
            path.append(following[path[-1]])
            seen.add(path[-1])
        paths.append(path)
    return sorted(paths, key=len, reverse=True)
