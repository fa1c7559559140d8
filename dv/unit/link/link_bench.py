# Link memory testbench: driver, reference model and checkers

import os
import random
import sys
from collections import Counter, deque
from dataclasses import dataclass, field
from pathlib import Path

import cocotb
from cocotb.clock import Clock
from cocotb.handle import Immediate
from cocotb.triggers import FallingEdge, ReadOnly

sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "secded"))

from secded_model import check_width, decode, encode  # noqa: E402

# Access kinds as numbered in the package
CHAIN_WRITE = 0
WALK_READ = 1
RECLAIM_READ = 2
LIST_PUSH = 3
LIST_POP = 4
NULL_WRITE = 5
SCRUB_READ = 6
SCRUB_WRITE = 7
KIND_NAMES = {
    0: "chain write",
    1: "walk read",
    2: "reclaim read",
    3: "list push",
    4: "list pop",
    5: "null write",
    6: "scrub read",
    7: "scrub write",
}

# LINK_INJECT fields
INJECT_DOUBLE = 1 << 16
INJECT_NEXT_CHAIN = 1 << 17
INJECT_NEXT_PUSH = 1 << 18
INJECT_ARM = 1 << 31

READ_LATENCY = 2
LINK_NULL = 0

# Grant codes of the bank arbiter
GRANT_WALK = 1
GRANT_CHAIN = 2
GRANT_LIST = 3
GRANT_RECLAIM = 4


class CheckError(AssertionError):
    pass


@dataclass
class Record:
    """Everything the checkers need about one cycle. The requests are those in the input slots,
    which the bank arbiters see, and the readies are the slot acceptances of the driver's requests."""

    cycle: int
    bank_on: list
    bank_open: list
    bank_awake: list
    walk: list
    list_req: list
    reclaim: object
    boost: bool
    pending: list
    list_writes: list
    walk_ready: int
    list_ready: int
    reclaim_ready: bool
    asleep: list
    access: list
    list_entries: list
    waking: list = field(default_factory=list)
    grants: dict = field(default_factory=dict)


class LinkBench:
    def __init__(self, dut, seed, watchdog=200_000):
        self.dut = dut
        self.rng = random.Random(seed)
        self.ports = len(dut.i_walk_valid)
        self.banks = len(dut.i_bank_on)
        self.page_w = len(dut.i_chain_page)
        self.index_w = len(dut.i_list_index) // self.banks
        self.bank_w = self.page_w - self.index_w
        self.tag_w = len(dut.o_chain_done_tag)
        self.check_w = check_width(self.page_w)
        self.pages_per_bank = 1 << self.index_w
        self.watchdog = watchdog

        # Reference state
        self.code = {}
        self.pending = [deque() for _ in range(self.banks)]
        self.order = deque()
        self.performed = [0] * self.banks
        self.reported = [0] * self.banks
        self.expect = {}
        self.last_walk = [self.ports - 1] * self.banks
        self.reclaim_wait = 0
        self.previous = None
        self.kinds = Counter()
        self.corrected = 0
        self.uncorrectable = 0
        self.counted_corrected = 0
        self.counted_uncorrectable = 0
        self.error_pages = []
        self.captured = []
        self.cycle = 0
        self.reclaim_waits = []
        self.current_wait = 0

        # Scrubber, injection and light-sleep state of the model
        self.bound = [0] * self.banks
        self.fix = [None] * self.banks
        self.scrub_reads = []
        self.scrub_writes = 0
        self.scrub_passes = []
        self.scrub_uncorrectable = 0
        self.scrub_uncorrectable_seen = 0
        self.captures = []
        self.inject_taken = False
        self.inject_bank = None
        self.inject_done_due = []
        self.inject_done_seen = 0
        self.injected = []
        self.sleep = [False] * self.banks
        self.idle_count = [0] * self.banks
        self.sleep_cycles = [0] * self.banks
        # Cycles out of light sleep, this one included, and the cycles the macro needs before an access. The
        # macro leaves light sleep in the cycle of the request that wakes the bank, one cycle ahead of it.
        self.wake = int(os.environ.get("LINK_WAKE", "1"))
        self.awake_run = [self.wake] * self.banks

        # Requests held by the driver
        self.walk = [None] * self.ports
        self.list_req = [None] * self.banks
        self.reclaim = None
        self.reclaim_busy = True

        # Input slots of the model: walker (page, scheduled), list entries with their cycle, reclaim pages
        self.walk_slot = [None] * self.ports
        self.list_slot = [deque() for _ in range(self.banks)]
        self.reclaim_slot = deque()
        self.reclaim_taken = []
        self.grant_log = []
        self.chain_log = []
        self.chain = None
        self.bank_on = [True] * self.banks
        # Power state apart from the macro power: a waking bank is on but not awake, and a
        # draining bank is awake but closed to new scrubber reads
        self.bank_awake = [True] * self.banks
        self.bank_draining = [False] * self.banks
        self.previous_open = [True] * self.banks
        self.busy_seen = [0] * self.banks
        self.power_rule = False
        self.share = 8
        self.chain_ready = 0
        self.scrub_interval = 0
        self.sleep_idle = 0
        self.inject = 0
        self.arm_low = 0
        self.driven_interval = 0
        self.interval_changed = 0

    # Address helpers
    def page(self, bank, index):
        return (bank << self.index_w) | index

    def split(self, page):
        return page >> self.index_w, page & (self.pages_per_bank - 1)

    def codeword(self, value):
        return (encode(value, self.page_w) << self.page_w) | value

    def known(self, bank, index):
        return (bank, index) in self.code

    def model_read(self, bank, index):
        stored = self.code.get((bank, index))
        if stored is None:
            return None
        return decode(stored & ((1 << self.page_w) - 1), stored >> self.page_w, self.page_w)

    # Signal helpers
    def pack(self, values, width):
        word = 0
        for position, value in enumerate(values):
            word |= (int(value) & ((1 << width) - 1)) << (position * width)
        return word

    def unpack(self, word, count, width):
        return [(word >> (position * width)) & ((1 << width) - 1) for position in range(count)]

    def get(self, name):
        return int(getattr(self.dut, name).value)

    def bits(self, name, count):
        word = self.get(name)
        return [(word >> position) & 1 for position in range(count)]

    async def start(self):
        # Assert reset before the first evaluation, which may see a clock edge from the random initial state
        self.dut.i_rst_n.value = Immediate(0)
        self.dut.i_bank_on.value = Immediate((1 << self.banks) - 1)
        self.dut.i_bank_awake.value = Immediate((1 << self.banks) - 1)
        self.dut.i_bank_draining.value = Immediate(0)
        self.drive()
        cocotb.start_soon(Clock(self.dut.i_clk, 10, unit="ns").start(start_high=False))
        for _ in range(4):
            await FallingEdge(self.dut.i_clk)
        self.dut.i_rst_n.value = 1

    def drive(self):
        dut = self.dut
        dut.i_bank_on.value = self.pack(self.bank_on, 1)
        dut.i_bank_awake.value = self.pack([on and awake for on, awake in zip(self.bank_on, self.bank_awake)], 1)
        dut.i_bank_draining.value = self.pack(self.bank_draining, 1)
        dut.i_reclaim_share.value = self.share
        if self.scrub_interval != self.driven_interval:
            self.interval_changed = self.cycle
            self.driven_interval = self.scrub_interval
        dut.i_scrub_interval.value = self.scrub_interval
        dut.i_light_sleep_idle.value = self.sleep_idle
        # The allocator's bump pointer counts the null writes since the bank woke
        dut.i_bump.value = self.pack(self.bound, self.index_w + 1)
        dut.i_inject.value = self.inject
        self.arm_low = 0 if self.inject & INJECT_ARM else self.arm_low + 1
        if self.chain is not None:
            page, next_page, tag = self.chain
            dut.i_chain_valid.value = 1
            dut.i_chain_page.value = page
            dut.i_chain_next.value = next_page
            dut.i_chain_tag.value = tag
        else:
            dut.i_chain_valid.value = 0
            dut.i_chain_page.value = 0
            dut.i_chain_next.value = 0
            dut.i_chain_tag.value = 0
        dut.i_walk_valid.value = self.pack([request is not None for request in self.walk], 1)
        dut.i_walk_page.value = self.pack([request[0] if request else 0 for request in self.walk], self.page_w)
        dut.i_walk_scheduled.value = self.pack([request[1] if request else 0 for request in self.walk], 1)
        dut.i_list_valid.value = self.pack([request is not None for request in self.list_req], 1)
        dut.i_list_write.value = self.pack([request[0] if request else 0 for request in self.list_req], 1)
        dut.i_list_null.value = self.pack([request[1] if request else 0 for request in self.list_req], 1)
        dut.i_list_index.value = self.pack([request[2] if request else 0 for request in self.list_req], self.index_w)
        dut.i_list_wdata.value = self.pack([request[3] if request else 0 for request in self.list_req], self.page_w)
        dut.i_reclaim_valid.value = 1 if self.reclaim is not None else 0
        dut.i_reclaim_page.value = self.reclaim if self.reclaim is not None else 0
        dut.i_reclaim_busy.value = int(self.reclaim_busy)

    async def step(self, policy=None):
        """Run one cycle: let the policy set requests, drive them and check the outputs."""
        if self.cycle >= self.watchdog:
            raise CheckError(f"cycle watchdog expired at {self.cycle} cycles")
        await FallingEdge(self.dut.i_clk)
        self.chain_ready = self.get("o_chain_ready")
        if policy is not None:
            policy(self)
        if self.chain is not None:
            bank, _ = self.split(self.chain[0])
            if not (self.chain_ready >> bank) & 1:
                raise CheckError(f"cycle {self.cycle}: driver pushed a chain write to bank {bank} without ready")
        self.drive()
        await ReadOnly()
        self.sample()
        self.cycle += 1

    async def run(self, cycles, policy=None):
        for _ in range(cycles):
            await self.step(policy)

    async def idle(self, cycles):
        """Drop every request and let the pipelines drain."""
        self.walk = [None] * self.ports
        self.list_req = [None] * self.banks
        self.reclaim = None
        self.chain = None
        await self.run(cycles)

    # Checkers
    def sample(self):
        cycle = self.cycle
        walk_ready = self.get("o_walk_ready")
        list_ready = self.get("o_list_ready")
        reclaim_ready = bool(self.get("o_reclaim_ready"))

        # Slot acceptance comes from the slot contents alone
        for port in range(self.ports):
            if bool((walk_ready >> port) & 1) != (self.walk_slot[port] is None):
                raise CheckError(f"cycle {cycle}: walker {port} ready {(walk_ready >> port) & 1} with slot {self.walk_slot[port]}")
        for bank in range(self.banks):
            if bool((list_ready >> bank) & 1) != (len(self.list_slot[bank]) < 2):
                raise CheckError(f"cycle {cycle}: list port {bank} ready with {len(self.list_slot[bank])} slotted")
        if reclaim_ready != (len(self.reclaim_slot) < 2):
            raise CheckError(f"cycle {cycle}: reclaim ready {int(reclaim_ready)} with {len(self.reclaim_slot)} slotted")

        self.check_responses(cycle)
        if self.previous is not None:
            self.check_arbitration(self.previous)
        self.check_done()
        self.check_events(cycle)
        asleep = self.check_sleep(cycle)
        waking = [not asleep[bank] and self.awake_run[bank] < self.wake for bank in range(self.banks)]

        # Memory accesses of this cycle, with the model contents before its writes
        access = []
        for bank in range(self.banks):
            ram = self.dut.g_bank[bank].u_bank
            if int(ram.memory_enable.value):
                index = int(ram.memory_index.value)
                access.append((int(ram.memory_write.value), index, int(ram.memory_wdata.value), self.code.get((bank, index))))
            else:
                access.append(None)

        # Requests the arbiters see this cycle: the slot contents
        snapshot = [list(queue) for queue in self.pending]
        list_writes = [set(entry[2] for entry in slot if entry[0]) for slot in self.list_slot]
        boost = self.reclaim_wait + 1 >= self.share
        bank_open = [on and awake and not draining
                     for on, awake, draining in zip(self.bank_on, self.bank_awake, self.bank_draining)]
        # Under the power manager's rule a bank shown idle may be shut down in the next cycle, so
        # a shut-down bank must show idle. Tests that shut a bank down at random leave this out.
        self.busy_seen = self.bits("o_bank_busy", self.banks)
        for bank in range(self.banks):
            if self.power_rule and not self.bank_on[bank] and self.busy_seen[bank]:
                raise CheckError(f"cycle {cycle} bank {bank}: busy while shut down")
        record = Record(
            cycle,
            list(self.bank_on),
            list(self.previous_open),
            [on and awake for on, awake in zip(self.bank_on, self.bank_awake)],
            list(self.walk_slot),
            [slot[0] if slot else None for slot in self.list_slot],
            self.reclaim_slot[0] if self.reclaim_slot else None,
            boost,
            snapshot,
            list_writes,
            walk_ready,
            list_ready,
            reclaim_ready,
            asleep,
            access,
            [list(slot) for slot in self.list_slot],
            waking,
        )

        # Grants of this cycle, from the bank arbiters; reads see the model before this cycle's writes
        reclaim_served = False
        for bank in range(self.banks):
            ram = self.dut.g_bank[bank].u_bank
            grant = int(ram.grant.value)
            if grant == GRANT_WALK:
                picks = [port for port in range(self.ports) if (int(ram.o_walk_grant.value) >> port) & 1]
                if len(picks) != 1 or self.walk_slot[picks[0]] is None:
                    raise CheckError(f"cycle {cycle} bank {bank}: walker grant {picks} without a slotted request")
                port = picks[0]
                request_bank, index = self.split(self.walk_slot[port][0])
                if request_bank != bank:
                    raise CheckError(f"cycle {cycle}: bank {bank} served walker {port} of bank {request_bank}")
                self.expect_read(cycle, ("walk", port), bank, index)
                record.grants[bank] = ("walk", port)
                self.walk_slot[port] = None
            elif grant == GRANT_LIST:
                if not self.list_slot[bank]:
                    raise CheckError(f"cycle {cycle} bank {bank}: list grant with an empty slot")
                entry = self.list_slot[bank].popleft()
                record.grants[bank] = ("list", bank)
                write, null, index, wdata, flip, _ = entry
                if not write:
                    self.expect_read(cycle, ("list", bank), bank, index)
                else:
                    self.perform_write(cycle, bank, index, self.codeword(LINK_NULL if null else wdata) ^ flip, flip)
            elif grant == GRANT_CHAIN:
                # The arbitration check of the next cycle confirms that the chain write was due
                if not self.pending[bank]:
                    raise CheckError(f"cycle {cycle} bank {bank}: chain write with an empty queue")
                index, next_page, flip, _ = self.pending[bank].popleft()
                self.perform_write(cycle, bank, index, self.codeword(next_page) ^ flip, flip)
                self.chain_log.append((cycle, bank, index))
            elif grant == GRANT_RECLAIM:
                if not self.reclaim_slot:
                    raise CheckError(f"cycle {cycle} bank {bank}: reclaim grant with an empty slot")
                request_bank, index = self.split(self.reclaim_slot[0])
                if request_bank != bank:
                    raise CheckError(f"cycle {cycle}: bank {bank} served reclaim of bank {request_bank}")
                self.expect_read(cycle, ("reclaim", 0), bank, index)
                record.grants[bank] = ("reclaim", 0)
                self.reclaim_slot.popleft()
                reclaim_served = True
                self.reclaim_waits.append(self.current_wait)
                self.current_wait = 0
            self.grant_log.append((cycle, bank, record.grants.get(bank)))
        if not reclaim_served and record.reclaim is not None:
            self.current_wait += 1

        # Reclaim wait of the slot head as seen by the share rule
        if record.reclaim is not None and not reclaim_served:
            self.reclaim_wait = min(self.reclaim_wait + 1, 255)
        else:
            self.reclaim_wait = 0

        # Requests taken into the slots this cycle, with the list write an armed injection corrupts
        chain_flip, list_flip = self.inject_pick(list(self.list_req), list_ready)
        for port in range(self.ports):
            if (walk_ready >> port) & 1 and self.walk[port] is not None:
                self.walk_slot[port] = self.walk[port]
                self.walk[port] = None
        for bank in range(self.banks):
            request = self.list_req[bank]
            if request is not None and (list_ready >> bank) & 1:
                write, null, index, wdata = request
                flip = list_flip if bank == self.inject_bank else 0
                if flip:
                    self.injected.append(("push" if not null else "null", bank, index, flip))
                if write and null:
                    self.bound[bank] = max(self.bound[bank], index + 1)
                if self.bank_on[bank]:
                    self.list_slot[bank].append((write, null, index, wdata, flip, cycle))
                self.list_req[bank] = None
        if reclaim_ready and self.reclaim is not None:
            self.reclaim_slot.append(self.reclaim)
            self.reclaim_taken.append(cycle)
            self.reclaim = None
        if self.chain is not None:
            page, next_page, tag = self.chain
            bank, index = self.split(page)
            self.pending[bank].append((index, next_page, chain_flip, cycle))
            self.order.append((bank, tag))
            if chain_flip:
                self.injected.append(("chain", bank, index, chain_flip))
            self.chain = None

        # A shut-down bank loses its contents, its written bound, its write-back and its list slot
        for bank in range(self.banks):
            if not self.bank_on[bank]:
                self.bound[bank] = 0
                self.fix[bank] = None
                self.list_slot[bank].clear()

        self.previous = record
        self.previous_open = bank_open

    def perform_write(self, cycle, bank, index, stored, flip):
        """A chain or list write reaches the memory at the end of this cycle."""
        self.code[(bank, index)] = stored
        if flip:
            self.inject_done_due.append(cycle + 1)
        fix = self.fix[bank]
        if fix is not None and fix[0] == index:
            self.fix[bank] = None

    def expect_read(self, cycle, destination, bank, index):
        result = self.model_read(bank, index)
        counted = result
        if result is None:
            # An entry the model does not know, such as one lost at a shutdown, still counts its errors
            stored = int(self.sram(bank).mem[index].value)
            counted = decode(stored & ((1 << self.page_w) - 1), stored >> self.page_w, self.page_w)
        if counted is not None:
            _, corrected, uncorrectable = counted
            self.corrected += corrected
            self.uncorrectable += uncorrectable
            if corrected or uncorrectable:
                self.error_pages.append(self.page(bank, index))
                kind = {"walk": WALK_READ, "list": LIST_POP, "reclaim": RECLAIM_READ}[destination[0]]
                self.captures.append((self.page(bank, index), kind, int(uncorrectable)))
        self.expect.setdefault(cycle + READ_LATENCY, []).append((destination, bank, index, result))

    def check_responses(self, cycle):
        expected = {destination: (bank, index, result) for destination, bank, index, result in self.expect.pop(cycle, [])}
        walk_valid = self.bits("o_walk_rvalid", self.ports)
        walk_next = self.unpack(self.get("o_walk_next"), self.ports, self.page_w)
        walk_bad = self.bits("o_walk_uncorrectable", self.ports)
        list_valid = self.bits("o_list_rvalid", self.banks)
        list_data = self.unpack(self.get("o_list_rdata"), self.banks, self.page_w)
        list_bad = self.bits("o_list_uncorrectable", self.banks)
        seen = {}
        for port in range(self.ports):
            if walk_valid[port]:
                seen[("walk", port)] = (walk_next[port], walk_bad[port])
        for bank in range(self.banks):
            if list_valid[bank]:
                seen[("list", bank)] = (list_data[bank], list_bad[bank])
        if self.get("o_reclaim_rvalid"):
            seen[("reclaim", 0)] = (self.get("o_reclaim_next"), self.get("o_reclaim_uncorrectable"))
        if set(seen) != set(expected):
            raise CheckError(f"cycle {cycle}: responses from {sorted(seen)}, expected {sorted(expected)}")
        for destination, (bank, index, result) in expected.items():
            if result is None:
                continue
            value, bad = seen[destination]
            data, _, uncorrectable = result
            if bool(bad) != uncorrectable:
                raise CheckError(f"cycle {cycle}: {destination} entry {bank}:{index} uncorrectable {bad}, expected {uncorrectable}")
            if not uncorrectable and value != data:
                raise CheckError(f"cycle {cycle}: {destination} entry {bank}:{index} read {value:#x}, expected {data:#x}")

    def check_done(self):
        reports = self.bits("o_access_valid", self.banks)
        kinds = self.unpack(self.get("o_access_kind"), self.banks, 3)
        for bank in range(self.banks):
            if reports[bank] and kinds[bank] == CHAIN_WRITE:
                self.performed[bank] += 1
        if self.get("o_chain_done"):
            if not self.order:
                raise CheckError(f"cycle {self.cycle}: chain done with no chain write outstanding")
            bank, tag = self.order.popleft()
            got = self.get("o_chain_done_tag")
            if got != tag:
                raise CheckError(f"cycle {self.cycle}: chain done tag {got}, expected {tag} (bank {bank})")
            self.reported[bank] += 1
            if self.reported[bank] > self.performed[bank]:
                raise CheckError(f"cycle {self.cycle}: chain done for bank {bank} before its write was performed")

    def eligible(self, record, bank, index):
        """A read waits for every queued chain write and slotted list write of its entry."""
        if any(entry[0] == index for entry in record.pending[bank]):
            return False
        return index not in record.list_writes[bank]

    def list_eligible(self, record, bank):
        """A slotted list access waits only for older chain writes of its entry, a chain write taken
        in the same cycle counting as younger."""
        request = record.list_req[bank]
        if request is None:
            return False
        index, taken = request[2], request[5]
        return not any(entry[0] == index and entry[3] < taken for entry in record.pending[bank])

    def list_age_stale(self, record, bank):
        """A chain write of the slotted list head's entry was taken in the cycle before."""
        index = record.list_req[bank][2]
        return any(entry[0] == index and entry[3] == record.cycle - 1 for entry in record.pending[bank])

    def chain_blocked(self, record, bank):
        """The oldest queued chain write waits for an older slotted list access of its entry."""
        if not record.pending[bank]:
            return False
        index, _, _, taken = record.pending[bank][0]
        return any(entry[2] == index and entry[5] <= taken for entry in record.list_entries[bank])

    def check_arbitration(self, record):
        """Check the access each bank made in the previous cycle against the priority rules."""
        reports = self.bits("o_access_valid", self.banks)
        kinds = self.unpack(self.get("o_access_kind"), self.banks, 3)
        for bank in range(self.banks):
            grant = record.grants.get(bank)
            kind = kinds[bank] if reports[bank] else None
            where = f"cycle {record.cycle} bank {bank}"

            # Requests this bank could serve
            scheduled = []
            best_effort = []
            for port, request in enumerate(record.walk):
                if request is None:
                    continue
                page, is_scheduled = request
                request_bank, index = self.split(page)
                if request_bank == bank and self.eligible(record, bank, index):
                    (scheduled if is_scheduled else best_effort).append(port)
            chain = bool(record.pending[bank]) and not self.chain_blocked(record, bank)
            list_request = record.list_req[bank]
            list_ok = self.list_eligible(record, bank)
            reclaim_ok = False
            if record.reclaim is not None:
                request_bank, index = self.split(record.reclaim)
                reclaim_ok = request_bank == bank and self.eligible(record, bank, index)

            if not record.bank_awake[bank] or record.asleep[bank] or record.waking[bank]:
                if kind is not None or grant is not None:
                    raise CheckError(f"{where}: access to a shut-down bank, or one in light sleep or in its wake time")
                continue

            # Expected winner by priority
            if reclaim_ok and record.boost:
                expected = "reclaim"
            elif scheduled:
                expected = "walk"
            elif chain:
                expected = "chain"
            elif best_effort:
                expected = "walk"
            elif list_ok:
                expected = "list"
            elif reclaim_ok:
                expected = "reclaim"
            else:
                expected = None

            # The bank clears the age of a performed chain write a cycle late, so a list access may
            # wait one cycle for a younger chain write of its entry that took over the same queue entry
            if expected == "list" and grant != ("list", bank) and self.list_age_stale(record, bank):
                expected = "reclaim" if reclaim_ok else None

            if expected == "chain":
                if grant is not None or kind != CHAIN_WRITE:
                    raise CheckError(f"{where}: expected a chain write, got grant {grant} kind {kind}")
                self.kinds[CHAIN_WRITE] += 1
                continue
            if expected is None:
                if grant is not None:
                    raise CheckError(f"{where}: grant {grant} with nothing eligible")
                self.check_scrub_access(record, bank, kind)
                continue
            if grant is None or grant[0] != expected:
                raise CheckError(f"{where}: granted {grant}, expected {expected}")

            # Walkers round robin from the last one granted in this bank
            if expected == "walk":
                candidates = scheduled if scheduled else best_effort
                order = [(self.last_walk[bank] + step) % self.ports for step in range(1, self.ports + 1)]
                winner = next(port for port in order if port in candidates)
                if grant[1] != winner:
                    raise CheckError(f"{where}: walker {grant[1]} granted, round robin expects {winner} of {candidates}")
                self.last_walk[bank] = winner
                wanted = WALK_READ
            elif expected == "list":
                write, null, index, wdata, flip, _ = list_request
                wanted = (NULL_WRITE if null else LIST_PUSH) if write else LIST_POP
            else:
                wanted = RECLAIM_READ
            if kind != wanted:
                raise CheckError(f"{where}: access reported as {KIND_NAMES.get(kind, kind)}, expected {KIND_NAMES[wanted]}")
            self.kinds[wanted] += 1

    def check_scrub_access(self, record, bank, kind):
        """With nothing else eligible, a bank may serve the scrubber: its write-back first."""
        where = f"cycle {record.cycle} bank {bank}"
        fix = self.fix[bank]
        if fix is not None and fix[2] <= record.cycle:
            if kind != SCRUB_WRITE:
                raise CheckError(f"{where}: write-back of entry {fix[0]} due, got kind {kind}")
            write, index, wdata, _ = record.access[bank]
            if not write or index != fix[0] or wdata != fix[1]:
                raise CheckError(f"{where}: write-back of entry {index} data {wdata:#x}, expected entry {fix[0]} data {fix[1]:#x}")
            self.code[(bank, index)] = wdata
            self.fix[bank] = None
            self.scrub_writes += 1
            self.kinds[SCRUB_WRITE] += 1
            return
        if kind is None:
            return
        if kind != SCRUB_READ:
            raise CheckError(f"{where}: access reported as {KIND_NAMES.get(kind, kind)} with nothing eligible")
        if self.scrub_interval == 0:
            raise CheckError(f"{where}: scrubber read while the scrubber is stopped")
        if not record.bank_open[bank]:
            raise CheckError(f"{where}: scrubber read of a bank that was waking, draining or shut down a cycle before")
        if fix is not None:
            raise CheckError(f"{where}: scrubber read with a write-back waiting")
        write, index, _, stored = record.access[bank]
        if write or index >= self.bound[bank]:
            raise CheckError(f"{where}: scrubber read of entry {index}, written bound {self.bound[bank]}")
        # A request made under the old interval may still be served after a change
        previous = self.scrub_reads[-1][0] if self.scrub_reads else None
        if previous is not None and previous > self.interval_changed + 1 and previous + self.scrub_interval > record.cycle:
            raise CheckError(f"{where}: scrubber reads at cycles {self.scrub_reads[-1][0]} and {record.cycle}, interval {self.scrub_interval}")
        self.scrub_reads.append((record.cycle, bank, index))
        self.kinds[SCRUB_READ] += 1
        if stored is None:
            raise CheckError(f"{where}: scrubber read of never-written entry {index}")
        data, corrected, uncorrectable = decode(stored & ((1 << self.page_w) - 1), stored >> self.page_w, self.page_w)
        self.corrected += corrected
        self.uncorrectable += uncorrectable
        if corrected or uncorrectable:
            self.error_pages.append(self.page(bank, index))
            self.captures.append((self.page(bank, index), SCRUB_READ, int(uncorrectable)))
        if uncorrectable:
            self.scrub_uncorrectable += 1
        if corrected:
            self.fix[bank] = (index, self.codeword(data), record.cycle + 2)

    def inject_pick(self, list_requests, list_ready):
        """Predict which write of this cycle an armed injection corrupts, and track ARM."""
        self.inject_bank = None
        word = self.inject
        if not word & INJECT_ARM:
            self.inject_taken = False
            return 0, 0
        if self.inject_taken:
            return 0, 0
        flip = 3 if word & INJECT_DOUBLE else 1
        page_mode = not word & (INJECT_NEXT_CHAIN | INJECT_NEXT_PUSH)
        target = word & 0xFFFF
        if self.chain is not None and (word & INJECT_NEXT_CHAIN or (page_mode and self.chain[0] == target)):
            self.inject_taken = True
            return flip, 0
        for bank, request in enumerate(list_requests):
            if request is None or not request[0]:
                continue
            _, null, index, _ = request
            if (word & INJECT_NEXT_PUSH and not null) or (page_mode and self.page(bank, index) == target):
                if (list_ready >> bank) & 1:
                    self.inject_bank = bank
                    self.inject_taken = True
                    return 0, flip
                break
        return 0, 0

    def check_events(self, cycle):
        """Scrubber passes and uncorrectable reads, injection completions and error captures."""
        if self.get("o_scrub_pass"):
            self.scrub_passes.append(cycle)
        if self.get("o_scrub_uncorrectable"):
            self.scrub_uncorrectable_seen += 1
        if self.get("o_inject_done"):
            if cycle not in self.inject_done_due:
                raise CheckError(f"cycle {cycle}: injection done without a corrupted write reaching the memory")
            self.inject_done_due.remove(cycle)
            self.inject_done_seen += 1
            # The register file clears ARM
            self.inject &= ~INJECT_ARM
        late = [due for due in self.inject_done_due if due < cycle]
        if late:
            raise CheckError(f"cycle {cycle}: injection done due at cycle {late[0]} never came, last corrupted {self.injected[-1:]}")
        self.counted_corrected += self.get("o_corrected")
        self.counted_uncorrectable += self.get("o_uncorrectable")
        if self.get("o_error_valid"):
            word = self.get("o_error_capture")
            self.captured.append((word & 0xFFFF, (word >> 16) & 7, (word >> 30) & 1))

    def check_sleep(self, cycle):
        """Follow the light-sleep rule from the busy outputs and compare the sleep state."""
        asleep = self.bits("o_light_sleep", self.banks)
        busy = self.bits("o_bank_busy", self.banks)
        scrub = self.bits("scrub_request", self.banks)
        for bank in range(self.banks):
            if bool(asleep[bank]) != self.sleep[bank]:
                raise CheckError(f"cycle {cycle} bank {bank}: light sleep {asleep[bank]}, expected {int(self.sleep[bank])}")
            self.sleep_cycles[bank] += asleep[bank]
            self.awake_run[bank] = 0 if asleep[bank] else min(self.awake_run[bank] + 1, self.wake)
            # Busy comes from registers, and a request on its way into a slot wakes its bank as well
            stay = busy[bank] or scrub[bank] or self.requested(bank) or not self.bank_on[bank] or self.sleep_idle == 0
            if stay:
                self.idle_count[bank] = 0
                self.sleep[bank] = False
            else:
                self.idle_count[bank] = min(self.idle_count[bank] + 1, 0xFFFF)
                if self.idle_count[bank] >= self.sleep_idle:
                    self.sleep[bank] = True
        return [bool(bit) for bit in asleep]

    def requested(self, bank):
        """A request of this cycle from the driver names the bank."""
        pages = [request[0] for request in self.walk if request is not None]
        if self.reclaim is not None:
            pages.append(self.reclaim)
        if self.chain is not None:
            pages.append(self.chain[0])
        return self.list_req[bank] is not None or any(self.split(page)[0] == bank for page in pages)

    def check_counters(self):
        corrected = self.counted_corrected
        uncorrectable = self.counted_uncorrectable
        if corrected != self.corrected or uncorrectable != self.uncorrectable:
            raise CheckError(
                f"error counters {corrected}/{uncorrectable}, expected {self.corrected}/{self.uncorrectable}"
            )

    def check_quiet(self):
        """After an idle period nothing is outstanding."""
        if self.order:
            raise CheckError(f"{len(self.order)} chain writes never reported done")
        if any(self.pending):
            raise CheckError("chain writes never performed")
        if any(self.walk_slot) or any(self.list_slot) or self.reclaim_slot:
            raise CheckError("requests left in the input slots")
        if self.expect:
            raise CheckError("read responses never arrived")
        if self.inject_done_due:
            raise CheckError("a corrupted write never reported done")
        if self.scrub_uncorrectable_seen != self.scrub_uncorrectable:
            raise CheckError(f"{self.scrub_uncorrectable_seen} uncorrectable scrubber reads reported, expected {self.scrub_uncorrectable}")
        self.check_counters()
        self.check_memory()

    def check_memory(self):
        """Every written entry of an awake bank holds what the model holds."""
        for (bank, index), stored in self.code.items():
            if not self.bank_on[bank] or any(entry[0] == index for entry in self.pending[bank]):
                continue
            held = int(self.sram(bank).mem[index].value)
            if held != stored:
                raise CheckError(f"entry {bank}:{index} holds {held:#x}, expected {stored:#x}")

    # Memory access for error injection
    def sram(self, bank):
        return self.dut.g_bank[bank].u_bank.u_sram

    def poke(self, bank, index, stored):
        self.sram(bank).mem[index].value = stored
        self.code[(bank, index)] = stored
