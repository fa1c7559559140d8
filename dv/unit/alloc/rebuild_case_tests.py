# Free-list rebuild cases

import os
from collections import Counter

import cocotb

from alloc_tests import Bench, awake_pages, field

BANK = 0
PUSH_DEPTH = 4
SCAN_READ = 1
SCAN_WAIT = 2
SCAN_EMIT = 3


class CaseBench(Bench):
    """Drives one bank cycle by cycle and watches its lists, its cache and the rebuild scan."""

    def __init__(self, dut):
        super().__init__(dut, ready_chance=1.0)
        self.awake = [int(b == BANK) for b in range(self.banks)]
        self.unit = dut.u_alloc.g_bank[BANK].u_bank
        self.scan = dut.u_audit.u_rebuild_scan
        self.audit = dut.u_audit
        self.cache_depth = 8
        self.list_pushes = Counter()
        self.scan_pushes = []
        self.verdict_pushes = []
        self.verdict_drops = []

    async def tick(self, ready=True, alloc=False, bad=False):
        """One cycle with the link port ready or not, one allocation or none, and the pop taken now marked bad."""
        self.ready_chance = 1.0 if ready else 0.0
        self.uncorrectable_chance = 1.0 if bad else 0.0
        await self.step(alloc_policy="fullest" if alloc else None)
        self.uncorrectable_chance = 0.0
        return self.sample()

    def trace(self, seen):
        if os.environ.get("REBUILD_TRACE"):
            self.dut._log.info(f"cycle {self.cycle}: scan state {int(self.scan.state_r.value)} word "
                               f"{int(self.scan.word_r.value)} mask {int(self.scan.mask_r.value):#x}, free read "
                               f"{int(self.audit.free_read_r.value)}, push {seen['push']}")

    def sample(self):
        """Read the bank's decisions of the current cycle."""
        unit = self.unit
        seen = {
            "cycle": self.cycle,
            "cut": int(unit.cut.value),
            "pop": int(unit.pop_accept.value),
            "pop_list": int(unit.pop_list.value),
            "push": int(unit.push_accept.value),
            "push_list": int(unit.push_list.value),
            "response": int(unit.response.value),
            "response_list": int(unit.response_list.value),
            "pending": int(unit.list_pending_r.value),
            "pipe_valid": int(unit.pop_pipe_valid_r.value),
            "pipe_list": int(unit.pop_pipe_list_r.value),
            "push_count": int(unit.push_count_r.value),
            "level": int(unit.level_r.value),
            "rebuilding": int(unit.rebuild_r.value),
        }
        if seen["push"]:
            index = int(unit.o_list_index.value)
            seen["push_index"] = index
            if seen["rebuilding"]:
                self.list_pushes[index] += 1
        dut = self.dut
        if int(dut.rebuild_push_valid.value) and int(dut.rebuild_push_ready.value):
            self.scan_pushes.append(self.index_of(int(dut.rebuild_push_page.value)))
        if int(unit.i_verdict_valid.value) and not int(unit.i_verdict_refused.value) and seen["rebuilding"]:
            index = int(unit.i_verdict_index.value)
            (self.verdict_pushes if int(unit.i_verdict_push.value) else self.verdict_drops).append(index)
        return seen

    def occupancy(self):
        unit = self.unit
        return (int(unit.level_r.value) + int(unit.reserved_r.value) + int(unit.entry_count_r.value) +
                int(unit.entry_checking.value))

    async def prepare(self, level):
        """From a bank whose pages are all free, leave level pages in the cache, one free waiting for a push and
        both lists idle with pages on them, the link port held busy."""
        dut = self.dut
        self.list_pushes.clear()
        self.scan_pushes.clear()
        self.verdict_pushes.clear()
        self.verdict_drops.clear()
        while len(self.live) < 24:
            await self.tick(alloc=True)
        for _ in range(40):
            await self.tick()
        assert self.occupancy() == 4 and int(self.unit.reserved_r.value) == 0, "cache did not settle at its mark"

        # Fill the cache with frees while the link port is busy, the last free waits for its push
        victims = sorted(self.live, key=self.index_of)[:5]
        for page in victims:
            self.free(page, source=0)
            while self.free_pending:
                await self.tick(ready=False)
        for _ in range(6):
            await self.tick(ready=False)
        seen = self.sample()
        assert seen["level"] == 8 and seen["push_count"] == 1, f"cache {seen['level']}, push FIFO {seen['push_count']}"

        # Take pages from the cache until it is below its refill mark
        for _ in range(int(self.unit.level_r.value) - level):
            await self.tick(ready=False, alloc=True)
        await self.tick(ready=False)
        counts = int(self.unit.list_count_r.value)
        lists = [field(counts, item, self.count_w) for item in range(2)]
        seen = self.sample()
        dut._log.info(f"cycle {self.cycle}: prepared, cache {seen['level']}, push FIFO {seen['push_count']}, "
                      f"lists hold {lists}, pops pending {seen['pending']:#04b}")
        assert seen["pending"] == 0 and min(lists) > 0 and seen["push_count"] == 1

    async def rebuild(self, limit=4000):
        """Let the rebuild run with the link port free, then let the refill settle."""
        start = self.cycle
        while not int(self.dut.o_rebuilding.value):
            await self.tick()
            assert self.cycle - start < 4, "no rebuild followed the cut"
        while int(self.dut.o_rebuilding.value):
            seen = await self.tick()
            self.trace(seen)
            assert self.cycle - start < limit, "watchdog: rebuild did not end"
        self.dut._log.info(f"cycle {self.cycle}: rebuild ended, {len(self.scan_pushes)} pages found by the scan, "
                           f"{len(self.verdict_pushes)} frees pushed and {len(self.verdict_drops)} left to the scan")
        for _ in range(40):
            await self.tick()

    def held_pages(self):
        """Every index the bank holds free: the two lists walked through the link memory, the cache and the push
        FIFO, with repeats."""
        unit = self.unit
        held = []
        heads = int(unit.list_head_r.value)
        counts = int(unit.list_count_r.value)
        for item in range(2):
            at = field(heads, item, self.index_w)
            for _ in range(field(counts, item, self.count_w)):
                held.append(at)
                at = self.index_of(self.memory[BANK][at])
        cache = int(unit.cache_r.value)
        head = int(unit.cache_head_r.value)
        for step in range(int(unit.level_r.value)):
            held.append(field(cache, (head + step) % self.cache_depth, self.index_w))
        fifo = int(unit.push_fifo_r.value)
        read = int(unit.push_read_r.value)
        for step in range(int(unit.push_count_r.value)):
            held.append(field(fifo, (read + step) % PUSH_DEPTH, self.index_w))
        return held

    def check_held(self, label):
        """Every free page of the bank is held exactly once, and nothing else is."""
        unit = self.unit
        assert int(unit.pending_r.value) == 0 and int(unit.reserved_r.value) == 0
        assert int(unit.entry_count_r.value) == 0 and int(unit.entry_flight_r.value) == 0
        held = Counter(self.held_pages())
        live = {self.index_of(p) for p in self.live if self.bank_of(p) == BANK}
        free = set(range(int(unit.bump_r.value))) - live
        twice = sorted(i for i, n in held.items() if n > 1)
        missing = sorted(free - set(held))
        extra = sorted(set(held) - free)
        pushed_twice = sorted(i for i, n in self.list_pushes.items() if n > 1)
        self.dut._log.info(f"{label}: {len(free)} free pages, {sum(held.values())} held, twice {twice[:8]}, "
                           f"missing {missing[:8]}, live but held {extra[:8]}, pushed twice {pushed_twice[:8]}, "
                           f"lost count {int(unit.lost_r.value)}")
        assert not pushed_twice, f"{label}: pages pushed twice during the rebuild: {pushed_twice[:8]}"
        assert not twice, f"{label}: pages held twice: {twice[:8]}"
        assert not missing, f"{label}: free pages lost: {missing[:8]}"
        assert not extra, f"{label}: live pages held free: {extra[:8]}"
        assert int(unit.lost_r.value) == 0

    async def hand_out_all(self, label):
        """Every page of the bank comes back exactly once."""
        total = awake_pages(self)
        left = await self.drain(limit=total * 3 + 1000)
        self.report(label)
        assert left == self.num_pages - total, f"{label}: free count {left} after the drain"
        assert len(self.live) == total, f"{label}: only {len(self.live)} of {total} pages came back"

    async def start(self):
        await self.reset()
        total = awake_pages(self)
        await self.drain(limit=total * 3 + 1000)
        await self.free_all(limit=total * 4 + 1000)
        await self.settle(20)


def other(item):
    return 1 - item


@cocotb.test()
async def ce5_pop_in_cut_cycle(dut):
    """CE-5: a cut with a pop of the other list taken in its cycle, one with that pop in flight, and one with the
    page of that pop in its audit check."""
    bench = CaseBench(dut)
    await bench.start()

    # Pop one list, push onto the other while the pop is out, and pop that list in the cycle the first response
    # comes back uncorrectable
    await bench.prepare(level=3)
    first = await bench.tick(bad=True)
    assert first["pop"], "no pop taken"
    cut_list = first["pop_list"]
    dut._log.info(f"cycle {first['cycle']}: pop of list {cut_list} taken, its response will be uncorrectable")
    second = await bench.tick(alloc=True)
    dut._log.info(f"cycle {second['cycle']}: push {second['push']} onto list {second['push_list']}, one allocation")
    assert second["push"] and second["push_list"] == other(cut_list), "no push onto the other list during the pop"
    third = await bench.tick()
    dut._log.info(f"cycle {third['cycle']}: cut {third['cut']} on list {third['response_list']}, "
                  f"pop {third['pop']} of list {third['pop_list']} in the same cycle")
    assert third["cut"] and third["response_list"] == cut_list, "the response was not uncorrectable"
    assert third["pop"] and third["pop_list"] == other(cut_list), "no pop of the other list in the cycle of the cut"
    await bench.rebuild()
    bench.check_held("pop in the cut cycle")
    await bench.hand_out_all("pop in the cut cycle")

    # Pop both lists in turn and cut the first while the second is out
    await bench.free_all(limit=awake_pages(bench) * 4 + 1000)
    await bench.settle(20)
    await bench.prepare(level=2)
    first = await bench.tick(bad=True)
    assert first["pop"], "no pop taken"
    cut_list = first["pop_list"]
    second = await bench.tick()
    dut._log.info(f"cycle {second['cycle']}: pop {second['pop']} of list {second['pop_list']} after the pop of "
                  f"list {cut_list}")
    assert second["pop"] and second["pop_list"] == other(cut_list), "no pop of the other list"
    third = await bench.tick()

    # Look behind the answered pop, since pops in flight are kept oldest first and the cut answers the oldest
    flight = (third["pipe_valid"] >> 1) & 1 and ((third["pipe_list"] >> 1) & 1) == other(cut_list)
    dut._log.info(f"cycle {third['cycle']}: cut {third['cut']} on list {third['response_list']}, pop of list "
                  f"{other(cut_list)} in flight {int(bool(flight))}")
    assert third["cut"] and third["response_list"] == cut_list, "the response was not uncorrectable"
    assert flight, "no pop of the other list in flight at the cut"
    await bench.rebuild()
    bench.check_held("pop in flight at the cut")
    await bench.hand_out_all("pop in flight at the cut")

    # Pop both lists in turn and cut the second while the page of the first waits for its audit check
    await bench.free_all(limit=awake_pages(bench) * 4 + 1000)
    await bench.settle(20)
    await bench.prepare(level=2)
    first = await bench.tick()
    second = await bench.tick(bad=True)
    assert first["pop"] and second["pop"], "the two pops were not taken"
    cut_list = second["pop_list"]
    await bench.tick()
    fourth = await bench.tick()
    unit = bench.unit
    checking = int(unit.entry_count_r.value) + int(unit.entry_checking.value)
    dut._log.info(f"cycle {fourth['cycle']}: cut {fourth['cut']} on list {fourth['response_list']}, "
                  f"{checking} refill page(s) of list {other(cut_list)} waiting for or in their audit check")
    assert fourth["cut"] and fourth["response_list"] == cut_list, "the response was not uncorrectable"
    assert checking, "no refill page waited for its audit check at the cut"
    await bench.rebuild()
    bench.check_held("refill in its check at the cut")
    await bench.hand_out_all("refill in its check at the cut")


@cocotb.test()
async def ce6_push_in_cut_cycle(dut):
    """CE-6: a free waiting for its push is pushed in the cycle its bank's lists are cut, and a free taken before
    the cut gets its verdict after it."""
    bench = CaseBench(dut)
    await bench.start()
    await bench.prepare(level=3)
    waiting = field(int(bench.unit.push_fifo_r.value), int(bench.unit.push_read_r.value), bench.index_w)

    # Pop with a free requested in the same cycle, hold the link port for a cycle, and release it in the cycle the
    # response comes back uncorrectable
    late = max(bench.live, key=bench.index_of)
    bench.free(late, source=0)
    first = await bench.tick(bad=True)
    assert first["pop"], "no pop taken"
    assert not bench.free_pending, "the free was not taken with the pop"
    dut._log.info(f"cycle {first['cycle']}: pop of list {first['pop_list']} taken, page {waiting} waits for a push, "
                  f"free of page {bench.index_of(late)} taken")
    await bench.tick(ready=False)
    third = await bench.tick()
    dut._log.info(f"cycle {third['cycle']}: cut {third['cut']}, push {third['push']} of page "
                  f"{third.get('push_index')} onto list {third['push_list']}")
    assert third["cut"], "the response was not uncorrectable"
    assert third["push"] and third["push_index"] == waiting, "the waiting free was not pushed in the cycle of the cut"
    await bench.rebuild()
    found = bench.scan_pushes.count(waiting)
    dut._log.info(f"page {waiting}: found {found} time(s) by the scan, pushed {bench.list_pushes[waiting]} time(s) "
                  "during the rebuild")
    assert found == 1, f"page {waiting} found {found} times by the scan"
    index = bench.index_of(late)
    dropped = bench.verdict_drops.count(index)
    found = bench.scan_pushes.count(index)
    dut._log.info(f"page {index}: verdict after the cut left to the scan {dropped} time(s), found {found} time(s) by "
                  f"the scan, pushed {bench.list_pushes[index]} time(s) during the rebuild")
    assert dropped == 1 and found == 1, f"page {index} freed across the cut was not left to the scan"
    bench.check_held("push in the cut cycle")
    await bench.hand_out_all("push in the cut cycle")


@cocotb.test()
async def ce7_free_meets_scan(dut):
    """CE-7: frees whose page-state read lands around the cycle the scan reads the page's word."""
    bench = CaseBench(dut)
    await bench.reset()
    total = awake_pages(bench)
    pages_per_word = int(dut.u_audit.PAGES_PER_WORD.value)
    words = bench.pages_per_bank // pages_per_word

    # Hold every page but those of the first two words, which fill the cache and the lists
    await bench.drain(limit=total * 3 + 1000)
    for page in sorted(bench.live, key=bench.index_of)[: 2 * pages_per_word]:
        while len(bench.free_pending) >= bench.sources:
            await bench.tick()
        bench.free(page)
    while bench.free_pending:
        await bench.tick()
    for _ in range(20):
        await bench.tick()

    # Measure the cycles from a free request to its page-state read
    probe = bench.page(BANK, bench.pages_per_bank - 1)
    bench.free(probe, source=0)
    issued = bench.cycle + 1
    latency = None
    for _ in range(20):
        await bench.tick()
        if int(bench.audit.free_read_r.value) and int(bench.audit.free_page_r.value) == probe:
            latency = bench.cycle - issued
            break
    assert latency is not None, "the probe free reached no page-state read"
    dut._log.info(f"a free reaches its page-state read {latency} cycles after it is requested")

    # Cut the lists at the next pop
    while not (await bench.tick(alloc=True, bad=True))["pop"]:
        pass
    while not int(dut.o_rebuilding.value):
        await bench.tick()
    dut._log.info(f"cycle {bench.cycle}: rebuild started")

    # Land one free on each offset from the scan's read of its word, a few words apart
    offsets = [-2, -1, 0, 1, 2, 3]
    assert 5 * len(offsets) < words - 1, f"{words} words per bank leave no room for the offsets"
    cases = []
    word = 5
    for offset in offsets:
        target_word = word
        word += 5
        page = bench.page(BANK, target_word * pages_per_word + bench.rng.randrange(pages_per_word))
        lead = 3
        while True:
            seen = await bench.tick()
            bench.trace(seen)
            if int(bench.scan.state_r.value) == SCAN_READ and int(bench.scan.word_r.value) == target_word - lead:
                break
            assert int(dut.o_rebuilding.value), "rebuild ended before the target word"
        # Words of live pages are read every four cycles
        read_cycle = bench.cycle + 4 * lead
        issue_cycle = read_cycle + offset - latency
        assert issue_cycle > bench.cycle, "free latency too long for the lead"
        while bench.cycle + 1 < issue_cycle:
            await bench.tick()
        bench.free(page, source=0)
        record = {"offset": offset, "page": bench.index_of(page), "word": target_word}
        while True:
            seen = await bench.tick()
            if int(bench.audit.free_read_r.value) and int(bench.audit.free_page_r.value) == page:
                break
            assert bench.cycle < issue_cycle + latency + 4, "free never read its page state"
        state = int(bench.scan.state_r.value)
        scan_word = int(bench.scan.word_r.value)
        record["read_cycle"] = seen["cycle"]
        record["scan"] = {SCAN_READ: "read", SCAN_WAIT: "wait", SCAN_EMIT: "emit"}.get(state, "idle")
        record["scan_word"] = scan_word
        record["scan_wants"] = int(bench.audit.rebuild_read.value) and scan_word == target_word
        record["scan_granted"] = int(bench.audit.bank_rebuild_grant.value) & 1
        record["push_decided"] = int(bench.audit.free_read_push.value)
        cases.append(record)

    await bench.rebuild()
    for record in cases:
        index = record["page"]
        record["found_by_scan"] = bench.scan_pushes.count(index)
        record["pushed_by_free"] = bench.verdict_pushes.count(index)
        record["left_to_scan"] = bench.verdict_drops.count(index)
        record["list_pushes"] = bench.list_pushes[index]
        dut._log.info(f"offset {record['offset']:+d}: page {index} of word {record['word']} read its state in cycle "
                      f"{record['read_cycle']} with the scan in {record['scan']} of word {record['scan_word']} "
                      f"(read granted {record['scan_granted']}), "
                      f"push decided {record['push_decided']}, found by the scan {record['found_by_scan']}, pushed "
                      f"by its free {record['pushed_by_free']}, list pushes {record['list_pushes']}")

    # The free that met the scan's read request must have been reached
    met = [r for r in cases if r["scan_wants"] and not r["scan_granted"]]
    assert met, "no free read its page state in the cycle the scan asked to read the page's word"
    passed = [r for r in cases if r["scan"] == "wait" and r["scan_word"] == r["word"]]
    assert passed, "no free read its page state in the cycle after the scan read the page's word"
    for record in cases:
        assert record["found_by_scan"] + record["pushed_by_free"] == 1, (
            f"offset {record['offset']:+d}: page {record['page']} found {record['found_by_scan']} times by the scan "
            f"and pushed {record['pushed_by_free']} times by its free"
        )
        assert record["list_pushes"] == 1, f"page {record['page']} pushed {record['list_pushes']} times"
        assert record["pushed_by_free"] == record["push_decided"], (
            f"offset {record['offset']:+d}: page {record['page']} pushed by its free {record['pushed_by_free']} times "
            f"with the push decided {record['push_decided']} at its page-state read"
        )
    bench.check_held("free meets the scan")
    await bench.hand_out_all("free meets the scan")
