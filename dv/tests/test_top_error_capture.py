# First-fault capture and the link and page fault counters

import sys
from pathlib import Path

import cocotb
import pytest

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

from model import queue_of  # noqa: E402
from model.geometry import CELL_BYTES  # noqa: E402
from model.pages import KIND_LIST_POP, Injection  # noqa: E402
from sim import SimulationError  # noqa: E402
from tb.admission import hold_ports, register  # noqa: E402
from tb.bench import run_top  # noqa: E402
from tb.errors import (  # noqa: E402
    COUNTER_DELAY,
    ErrorsEnv,
    FaultWatch,
    LinkEntries,
    irq_names,
    list_paths,
    stop_page_checks,
)
from tb.flush import flush, hold_queues, wait_flush, write_flush  # noqa: E402
from tb.power import commit_settings  # noqa: E402
from tb.review_env import ReviewEnv  # noqa: E402

FLUSHED_PORT = 5
HELD_PORT = 4
ALLOC_PORT = 3
FREE_BURST = 12
SECOND_BURST = 3
ALLOC_CHAIN = 6
ALLOC_ROUNDS = 40
SHORTEST_LIST = 24
HELD_CELLS = 40
BURST_LENGTH = 1500
WALKER_FRAMES = 6
SENT_CLASS = 3
WALKED_CLASS = 2
TOGETHER_BURST = 24
TOGETHER_READY = 0.5
TOGETHER_CHAIN = 12

FILL_ROUNDS = 60
CORRUPT_PORT = 5
CORRUPT_RUNS = (48, 128, 256)
HELD_CUT_PORTS = [0, 1, 2]

# A pressure limit equal to its window never wakes a bank
NO_PRESSURE = 0xFFFFFFFF

# A bank that drains and shuts down may hold a page that an injected link still leads to, so no bank drains
NO_DRAIN = 0xFFFFFF

# Reason of the expected failure
NOT_OBSERVABLE = ("faults in one cycle cannot be judged: the allocator checks a free at its grant, one a cycle, "
                  "which no observation point shows (free_valid with free_ready is its slot taking it), and a "
                  "refused allocation shows at none, so no test sees whether PAGE_CAPTURE takes a double "
                  "allocation before a double free of the same cycle")


class CheckNotObservable(Exception):
    """Every check passed except the one that the observation points cannot decide."""


class Findings:
    """Failed checks, kept so that the later parts still run."""

    def __init__(self, env):
        self.env = env
        self.failures = []

    def fail(self, message):
        self.env.log.error("%s (the test goes on and fails at its end)", message)
        self.failures.append(message)

    def expect(self, what, seen, expected):
        if seen != expected:
            self.fail(f"{what} reads {seen}, expected {expected}")

    def finish(self):
        if self.failures:
            self.env.fail(f"{len(self.failures)} checks failed: " + " | ".join(self.failures[:6]))
        self.env.log.info("every check passed")


async def fields(env, name):
    return env.registers.map.decode(name, await register(env, name))


async def warm_up(env, frames):
    """Random frames through every port, so that pages have been allocated and freed in the awake banks."""
    ports = env.geometry.num_ports
    rng = env.rng
    hold_ports(env, [])
    for _ in range(frames):
        env.send(env.forwarding.frame(rng.randrange(ports), env.forwarding.random_map(0.3), rng.randint(64, 1500),
                                      class_id=rng.randrange(6)))
    await env.drain(limit=100_000)


async def queue_two_cell_frames(env, count, src=0):
    """Queue two-cell frames on the held flushed queue, one after another, and return their (head, second) pages."""
    mark = len(env.pages.alloc_log)
    for _ in range(count):
        env.send(env.forwarding.unicast(src, FLUSHED_PORT, 2 * CELL_BYTES - 28, class_id=0))
    await env.wait_for(env.sources_idle, 20_000, "two-cell frames queued")
    await env.cycles(300)
    pages = [page for _, page in env.pages.alloc_log[mark:]]
    if len(pages) != 2 * count:
        env.fail(f"{len(pages)} pages allocated for {count} two-cell frames")
    return list(zip(pages[0::2], pages[1::2]))


def redirect_heads(env, watch, links, frames, exclude=()):
    """Point the link of each frame's head at a free page, so that reclaim frees that page again.

    The free pages are taken from those freed since the reset, which nothing allocates while the block is quiet.
    """
    free = sorted(watch.ever - watch.live - set(exclude))
    if len(free) < len(frames):
        env.fail(f"{len(free)} freed pages to point at, {len(frames)} needed")
    targets = env.rng.sample(free, len(frames))
    for (head, second), target in zip(frames, targets):
        following, corrected, uncorrectable = links.read(head)
        if following != second or corrected or uncorrectable:
            env.fail(f"link of head 0x{head:x} holds 0x{following:x} (corrected {corrected}, uncorrectable "
                     f"{uncorrectable}), expected a clean 0x{second:x}")
        links.point(head, target)
    return targets


async def check_capture(env, findings, expected, label):
    """PAGE_CAPTURE against a fault (cycle, free, page), or against no fault."""
    capture = await fields(env, "PAGE_CAPTURE")
    if expected is None:
        wanted = {"PAGE": 0, "FREE": 0, "VALID": 0}
    else:
        wanted = {"PAGE": expected[2], "FREE": expected[1], "VALID": 1}
    env.log.info("%s: PAGE_CAPTURE %s, expected %s", label, capture, wanted)
    if capture != wanted:
        findings.fail(f"{label}: PAGE_CAPTURE {capture}, expected {wanted}")


async def check_capture_among(env, findings, label, allocated, freed):
    """PAGE_CAPTURE against the first of several faults whose order is not known: a refused allocation of a page
    in ``allocated`` or a double free of a page in ``freed``."""
    capture = await fields(env, "PAGE_CAPTURE")
    candidates = set(freed) if capture["FREE"] else set(allocated)
    env.log.info("%s: PAGE_CAPTURE %s, expected a refused allocation of %s or a double free of %s", label, capture,
                 sorted(hex(page) for page in allocated), sorted(hex(page) for page in freed))
    if not capture["VALID"] or capture["PAGE"] not in candidates:
        findings.fail(f"{label}: PAGE_CAPTURE {capture}, expected a refused allocation of "
                      f"{sorted(hex(page) for page in allocated)} or a double free of "
                      f"{sorted(hex(page) for page in freed)}")
    return capture


async def check_faults(env, findings, watch, label):
    faults = await fields(env, "PAGE_FAULTS")
    wanted = {"ALLOC": len(watch.double_allocs), "FREE": len(watch.double_frees)}
    together = watch.taken_together()
    env.log.info("%s: PAGE_FAULTS %s, faults seen on the observation nets %s, %d edges at which slots took several "
                 "%s", label, faults, wanted, len(together), sorted(together.items())[:6])
    if faults != wanted:
        findings.fail(f"{label}: PAGE_FAULTS {faults}, {wanted} faults seen")


async def walkers_and_reclaim(env, findings, watch, links, open_ports, queue):
    """Lone walkers and reclaim free pages a second time together. Return the double frees as (cycle, source, page)
    at the edges their slots took them.

    Each walker frame's head links to the second page of a frame already sent, which still holds the same 64
    bytes as the walker frame's own second cell, so the copy leaves as sent and the walker frees that page again.
    """
    sent = [queue_of(port, SENT_CLASS) for port in open_ports]
    walked = [queue_of(port, WALKED_CLASS) for port in open_ports]
    hold_queues(env, sent + walked + [queue])
    sources, mark = [], len(env.pages.alloc_log)
    for number in range(len(open_ports) * WALKER_FRAMES):
        spec = env.forwarding.unicast(0, open_ports[number % len(open_ports)], 2 * CELL_BYTES, class_id=SENT_CLASS)
        sources.append(spec)
        env.send(spec)
    await env.wait_for(env.sources_idle, 40_000, "frames to be sent first queued")
    await env.cycles(300)
    first_pages = [page for _, page in env.pages.alloc_log[mark:]]
    mark = len(env.pages.alloc_log)
    for number, spec in enumerate(sources):
        payload = bytes(env.rng.getrandbits(8) for _ in range(CELL_BYTES)) + spec.data[CELL_BYTES:]
        env.send(env.forwarding.frame(1, 1 << open_ports[number % len(open_ports)], len(payload), data=payload,
                                      class_id=WALKED_CLASS))
    await env.wait_for(env.sources_idle, 40_000, "walker frames queued")
    await env.cycles(300)
    walker_pages = [page for _, page in env.pages.alloc_log[mark:]]
    reclaim_frames = await queue_two_cell_frames(env, TOGETHER_BURST, src=2)
    if len(first_pages) != 2 * len(sources) or len(walker_pages) != 2 * len(sources):
        env.fail(f"{len(first_pages)} and {len(walker_pages)} pages allocated for {len(sources)} two-cell frames "
                 "each")

    # The first frames leave and free their pages, which keep their data while nothing is allocated
    delivered = env.model.stats.get("delivered", 0)
    hold_queues(env, walked + [queue])
    await env.wait_for(lambda: env.model.stats.get("delivered", 0) >= delivered + len(sources), 40_000,
                       "first frames sent")
    await env.cycles(300)
    targets = first_pages[1::2]
    if set(targets) & watch.live:
        env.fail(f"second pages {sorted(hex(page) for page in set(targets) & watch.live)} still live")

    # The page monitor forgets a page's data write when the page is freed, so give it back for the pages that the
    # walkers are led to read
    for target in targets:
        env.pages.written[target] = env.cycle()
    for head, second, target in zip(walker_pages[0::2], walker_pages[1::2], targets):
        following, _, uncorrectable = links.read(head)
        if following != second or uncorrectable:
            env.fail(f"link of head 0x{head:x} holds 0x{following:x}, expected 0x{second:x}")
        links.point(head, target)
    redirect_heads(env, watch, links, reclaim_frames, exclude=targets)
    mark = len(watch.double_frees)
    env.log.info("%d walker frames point at sent pages with their data, %d flushed frames at freed pages",
                 len(targets), len(reclaim_frames))

    # Every open port, slowed by random egress backpressure, and the flush at once
    delivered = env.model.stats.get("delivered", 0)
    env.set_backpressure(TOGETHER_READY, open_ports)
    hold_queues(env, [queue])
    await flush(env, queue)
    await env.wait_for(lambda: env.model.stats.get("delivered", 0) >= delivered + len(targets), 40_000,
                       "walker frames sent")
    env.set_backpressure(1.0, open_ports)
    await env.cycles(COUNTER_DELAY)
    together = watch.double_frees[mark:]
    several = {cycle: count for cycle, count in watch.taken_together().items() if together and cycle >= together[0][0]}
    env.log.info("%d double frees taken by their slots at (cycle, source) %s, %d edges at which slots took several: "
                 "%s", len(together), [(cycle, source) for cycle, source, _ in together], len(several),
                 sorted(several.items()))
    findings.expect("double frees seen", len(together), len(targets) + len(reclaim_frames))
    faults = await fields(env, "PAGE_FAULTS")
    findings.expect("PAGE_FAULTS.FREE after walkers and reclaim together", faults["FREE"], len(watch.double_frees))
    findings.expect("PAGE_FAULTS.ALLOC after walkers and reclaim together", faults["ALLOC"], 0)
    return together


@cocotb.test()
async def page_fault_capture(dut):
    env = ReviewEnv(dut, watchdog=1_500_000)
    watch = FaultWatch(env)
    links = LinkEntries(env)
    await env.start()
    findings = Findings(env)
    await commit_settings(env, SCRUB_INTERVAL=0, DWELL=NO_DRAIN)
    env.scheduler.enabled = True
    queue = queue_of(FLUSHED_PORT, 0)
    await warm_up(env, 8 * env.geometry.num_ports)

    # Two-cell frames whose head links point at freed pages, flushed, so reclaim frees those pages a second time
    hold_ports(env, [FLUSHED_PORT])
    frames = await queue_two_cell_frames(env, FREE_BURST)
    targets = redirect_heads(env, watch, links, frames)
    stop_page_checks(env)
    await register(env, "PAGE_CAPTURE", value=0)
    await register(env, "PAGE_FAULTS", value=0)
    await register(env, "IRQ_STATUS", value=0xFFFF)
    env.log.info("burst of double frees: %d heads point at freed pages %s", len(frames),
                 [hex(page) for page in targets])
    await flush(env, queue)
    await env.cycles(COUNTER_DELAY)
    freed_again = [page for _, _, page in watch.double_frees]
    env.log.info("double frees seen at cycles %s", [cycle for cycle, _, _ in watch.double_frees])
    if sorted(freed_again) != sorted(targets):
        findings.fail(f"double frees of {sorted(hex(page) for page in freed_again)}, expected the pages "
                      f"{sorted(hex(page) for page in targets)}")
    first = watch.faults()[0] if watch.faults() else None
    await check_faults(env, findings, watch, "double frees")
    await check_capture(env, findings, first, "double frees")
    seen = irq_names(await register(env, "IRQ_STATUS"))
    if "DOUBLE_FREE" not in seen or "DOUBLE_ALLOC" in seen:
        findings.fail(f"IRQ_STATUS {sorted(seen)} after double frees only")

    # One free-list entry of a bank leads through live pages and back into the list, so allocations take each of
    # those pages exactly once more
    hold_ports(env, [HELD_PORT, FLUSHED_PORT])
    mark = len(env.pages.alloc_log)
    for src in range(2):
        env.send(env.forwarding.unicast(src, HELD_PORT, HELD_CELLS * CELL_BYTES - 7, class_id=0))
    await env.wait_for(env.sources_idle, 20_000, "held frames stored")
    await env.cycles(300)
    held = {}
    for _, page in env.pages.alloc_log[mark:]:
        held.setdefault(watch.bank_of(page), []).append(page)
    choices = []
    for bank, pages in held.items():
        paths = list_paths(watch, links, bank)
        if len(pages) >= ALLOC_CHAIN and paths and len(paths[0]) >= SHORTEST_LIST:
            choices.append((len(paths[0]), bank, paths[0]))
    if not choices:
        env.fail(f"no bank holds {ALLOC_CHAIN} live pages and a free list of {SHORTEST_LIST} pages")
    _, bank, path = max(choices)
    chain = held[bank][:ALLOC_CHAIN]
    entry = path[len(path) // 2]
    rejoin = links.read(entry)[0]
    links.point(entry, chain[0])
    for page, following in zip(chain, chain[1:]):
        links.point(page, following)
    links.point(chain[-1], rejoin)
    env.log.info("bank %d: free page 0x%x, %d deep in a list path of %d pages, leads through live pages %s and "
                 "back to 0x%x", bank, entry, len(path) // 2, len(path), [hex(page) for page in chain], rejoin)
    cuts_before = await register(env, "LIST_CUTS")
    ports = env.geometry.num_ports
    wanted = ALLOC_CHAIN
    hold_ports(env, [HELD_PORT, FLUSHED_PORT, ALLOC_PORT])
    for round_number in range(ALLOC_ROUNDS):
        for src in range(ports):
            env.send(env.forwarding.unicast(src, ALLOC_PORT, BURST_LENGTH, class_id=1))
        await env.wait_for(env.sources_idle, 40_000, "allocation burst sent")
        if (await fields(env, "PAGE_FAULTS"))["ALLOC"] >= ALLOC_CHAIN:
            break
    await env.cycles(COUNTER_DELAY)
    faults = await fields(env, "PAGE_FAULTS")
    cuts = await register(env, "LIST_CUTS")
    env.log.info("after %d allocation bursts: PAGE_FAULTS %s, LIST_CUTS %d (was %d), double allocations on the "
                 "observation nets %d", round_number + 1, faults, cuts, cuts_before, len(watch.double_allocs))

    # A refused allocation does not show on alloc_valid, so the count is the live pages on the list
    findings.expect("PAGE_FAULTS.ALLOC after one pass through the live pages", faults["ALLOC"], wanted)
    findings.expect("PAGE_FAULTS.FREE after the double allocations", faults["FREE"], len(watch.double_frees))
    findings.expect("LIST_CUTS", cuts, cuts_before)
    await check_capture(env, findings, first, "after the double allocations")
    seen = irq_names(await register(env, "IRQ_STATUS"))
    if "DOUBLE_ALLOC" not in seen:
        findings.fail(f"IRQ_STATUS {sorted(seen)} after double allocations")
    refused_allocs = faults["ALLOC"]

    # A clear empties the capture, and the next fault is captured
    await register(env, "PAGE_CAPTURE", value=0)
    await check_capture(env, findings, None, "after a clear")
    hold_ports(env, [HELD_PORT, ALLOC_PORT, FLUSHED_PORT])
    mark = len(watch.faults())
    frames = await queue_two_cell_frames(env, SECOND_BURST, src=1)
    targets = redirect_heads(env, watch, links, frames)
    await flush(env, queue)
    await env.cycles(COUNTER_DELAY)
    later = watch.faults()[mark:]
    env.log.info("second burst: faults %s", [(cycle, free, hex(page)) for cycle, free, page in later])
    await check_capture(env, findings, later[0] if later else None, "second burst after the clear")
    faults = await fields(env, "PAGE_FAULTS")
    env.log.info("every burst: PAGE_FAULTS %s", faults)
    findings.expect("PAGE_FAULTS.FREE after every burst", faults["FREE"], len(watch.double_frees))
    findings.expect("PAGE_FAULTS.ALLOC after every burst", faults["ALLOC"], refused_allocs)

    # Lone walkers and reclaim free pages a second time together, so that some faults share a cycle. Each walker
    # frame's head links to the second page of a frame already sent, which still holds the same 64 bytes as the
    # walker frame's own second cell, so the copy leaves as sent and the walker frees that page again.
    # The counters clear on a write
    await register(env, "PAGE_FAULTS", value=0)
    faults = await fields(env, "PAGE_FAULTS")
    if faults["ALLOC"] or faults["FREE"]:
        findings.fail(f"PAGE_FAULTS {faults} after a clear")
    env.log.info("faults in all: %d double allocations, %d double frees, %d edges at which slots took several",
                 len(watch.double_allocs), len(watch.double_frees), len(watch.taken_together()))
    findings.finish()


async def allocations_and_frees_together(env, findings, watch, links, queue):
    """Refused allocations from a free list led through live pages while reclaim frees pages a second time.

    A refused allocation does not show on the observation nets, so whether one shares a cycle with a double free
    cannot be seen. The totals must still be exact, and the log gives the pops of the led list next to the double
    frees. PAGE_CAPTURE, cleared before the first refused allocation, must hold one of the led live pages, and,
    cleared again at the flush, a led live page or a page freed again.
    """
    ports = env.geometry.num_ports
    hold_ports(env, range(ports))
    hold_queues(env, [])
    mark = len(env.pages.alloc_log)
    for src in range(2):
        env.send(env.forwarding.unicast(src, HELD_PORT, HELD_CELLS * CELL_BYTES - 7, class_id=0))
    await env.wait_for(env.sources_idle, 20_000, "held frames stored")
    await env.cycles(300)
    held = {}
    for _, page in env.pages.alloc_log[mark:]:
        held.setdefault(watch.bank_of(page), []).append(page)
    reclaim_frames = await queue_two_cell_frames(env, TOGETHER_BURST, src=2)

    # The led list leaves its path halfway down, below the pages a cache can hold, and the pages reclaim frees again
    # lie at the far ends of the long paths of other banks, which the bursts below stop short of
    choices = []
    for bank, pages in held.items():
        paths = list_paths(watch, links, bank)
        if len(pages) >= TOGETHER_CHAIN and paths and len(paths[0]) >= SHORTEST_LIST:
            choices.append((len(paths[0]), bank, paths[0]))
    if not choices:
        env.fail(f"no bank holds {TOGETHER_CHAIN} live pages and a free list of {SHORTEST_LIST} pages")
    _, bank, path = max(choices)
    far = []
    for other in range(env.geometry.num_banks):
        for other_path in list_paths(watch, links, other) if other != bank else ():
            if len(other_path) >= SHORTEST_LIST:
                far += other_path[-len(other_path) // 3:]
    if len(far) < len(reclaim_frames):
        env.fail(f"{len(far)} pages at the far ends of free lists, {len(reclaim_frames)} needed")
    chain = held[bank][:TOGETHER_CHAIN]
    entry = path[len(path) // 2]
    rejoin = links.read(entry)[0]
    links.point(entry, chain[0])
    for page, following in zip(chain, chain[1:]):
        links.point(page, following)
    links.point(chain[-1], rejoin)
    targets = env.rng.sample(far, len(reclaim_frames))
    for (head, second), target in zip(reclaim_frames, targets):
        if links.read(head)[0] != second:
            env.fail(f"link of head 0x{head:x} does not lead to 0x{second:x}")
        links.point(head, target)
    env.log.info("bank %d: free page 0x%x leads through %d live pages, %d flushed frames lead to far list pages",
                 bank, entry, len(chain), len(reclaim_frames))

    # Pops of the led bank, to compare with the cycles of the double frees
    pops = []
    watching = [True]

    async def watch_pops():
        top = env.top
        while watching[0]:
            await env.edge
            valid = top.link_access_valid.value
            if valid.is_resolvable and int(valid) >> bank & 1 \
                    and (int(top.link_access_kind.value) >> (3 * bank) & 7) == KIND_LIST_POP:
                pops.append(env.cycle())

    # Short allocation bursts until the first refused allocation, then the flush while the rest follow
    cocotb.start_soon(watch_pops())
    await register(env, "PAGE_CAPTURE", value=0)
    await check_capture(env, findings, None, "before the led list is popped")
    before = await fields(env, "PAGE_FAULTS")
    frees_mark = len(watch.double_frees)
    allocs_mark = len(env.pages.alloc_log)
    flushed = False
    for _ in range(ALLOC_ROUNDS):
        for src in range(ports):
            env.send(env.forwarding.unicast(src, ALLOC_PORT, BURST_LENGTH, class_id=1))
        for _ in range(8):
            await env.cycles(16)
            faults = await fields(env, "PAGE_FAULTS")
            if not flushed and faults["ALLOC"] > before["ALLOC"]:
                await check_capture_among(env, findings, "first refused allocation", chain, ())
                await write_flush(env, queue)
                await register(env, "PAGE_CAPTURE", value=0)
                env.log.info("flush written and PAGE_CAPTURE cleared at cycle %d, with %d refused allocations",
                             env.cycle(), faults["ALLOC"] - before["ALLOC"])
                flushed = True
        if faults["ALLOC"] - before["ALLOC"] >= TOGETHER_CHAIN and flushed:
            break
    if not flushed:
        env.fail("no refused allocation from the led list")
    await wait_flush(env, queue)
    await env.cycles(COUNTER_DELAY)
    watching[0] = False
    faults = await fields(env, "PAGE_FAULTS")
    frees = watch.double_frees[frees_mark:]
    allocated = {page for _, page in env.pages.alloc_log[allocs_mark:]}
    taken = [page for page in targets if page in allocated]
    if taken:
        findings.fail(f"pages {[hex(page) for page in taken]} meant to be freed again were allocated first")
    near = min((abs(pop - cycle) for pop in pops for cycle, _, _ in frees), default=None)
    env.log.info("refused allocations %d, double frees %d at cycles %s, pops of bank %d at %s, nearest pop to a "
                 "double free %s cycles", faults["ALLOC"] - before["ALLOC"], len(frees),
                 [cycle for cycle, _, _ in frees], bank, pops[:40], near)
    findings.expect("refused allocations with double frees going on", faults["ALLOC"] - before["ALLOC"],
                    TOGETHER_CHAIN)
    findings.expect("PAGE_FAULTS.FREE with refused allocations going on", faults["FREE"], len(watch.double_frees))
    findings.expect("double frees of the flushed frames", len(frees), len(reclaim_frames))
    await check_capture_among(env, findings, "refused allocations and double frees together", chain,
                              [page for _, _, page in frees])


@cocotb.test()
async def page_faults_in_one_cycle(dut):
    env = ReviewEnv(dut, watchdog=1_500_000)
    watch = FaultWatch(env)
    links = LinkEntries(env)
    await env.start()
    findings = Findings(env)
    ports = env.geometry.num_ports
    queue = queue_of(FLUSHED_PORT, 0)
    await commit_settings(env, SCRUB_INTERVAL=0, DWELL=NO_DRAIN)
    env.scheduler.enabled = True
    await warm_up(env, 8 * ports)
    stop_page_checks(env)
    await register(env, "PAGE_FAULTS", value=0)
    await register(env, "PAGE_CAPTURE", value=0)
    await check_capture(env, findings, None, "before the faults")

    # Walkers on every port and reclaim free pages a second time together
    together = await walkers_and_reclaim(env, findings, watch, links, list(range(ports)), queue)
    await check_capture_among(env, findings, "walkers and reclaim together", (), [page for _, _, page in together])
    takes = {}
    for cycle, _, _ in together:
        takes[cycle] = takes.get(cycle, 0) + 1
    env.log.info("slots took %d double frees at %d edges, two or more at %d, which the allocator grants and checks "
                 "one a cycle", len(together), len(takes), sum(1 for count in takes.values() if count > 1))

    # Refused allocations and double frees at the same time
    await allocations_and_frees_together(env, findings, watch, links, queue)
    if findings.failures:
        findings.finish()
    env.log.info("every check that the observation points can decide passed")
    env.fail(NOT_OBSERVABLE)


async def corrupt_free_page(env, bank, port):
    """Push one page of a bank onto its free list with a double-bit error, and return the page.

    One-cell frames queue on the held port, and the next link write of the last of them that holds a page of the
    bank is armed. The frames leave in order, and the frees before it fill the bank's cache, so that its free is
    pushed. If it still went to the cache, the arming is taken back and a longer run of frames is tried.
    """
    ports = env.geometry.num_ports
    for frames in CORRUPT_RUNS:
        hold_ports(env, range(ports))
        mark = len(env.pages.alloc_log)
        for number in range(frames):
            env.send(env.forwarding.unicast(number % ports, port, env.rng.randint(1, CELL_BYTES), class_id=0))
        await env.wait_for(env.sources_idle, 20_000, "one-cell frames sent")
        await env.cycles(500)
        pages = [page for _, page in env.pages.alloc_log[mark:]]
        in_bank = [page for page in pages if env.ledger.bank_of(page) == bank]
        if len(pages) != frames:
            env.fail(f"{len(pages)} pages allocated for {frames} one-cell frames")
        page = in_bank[-1] if in_bank else None
        if page is not None:
            injection = Injection("page", True, page=page)
            await env.arm(injection)
        hold_ports(env, [other for other in range(ports) if other != port])
        await env.wait_for(lambda: env.model.stats.get("delivered", 0) >= env.delivered_mark + frames, 40_000,
                           "one-cell frames sent")
        env.delivered_mark = env.model.stats.get("delivered", 0)
        await env.cycles(500)
        armed = (await env.read("LINK_INJECT")) >> 31
        env.log.info("%d one-cell frames, %d of them in bank %d, the last at page %s, armed after they left: %d",
                     frames, len(in_bank), bank, hex(page) if page is not None else None, armed)
        if page is not None and not armed:
            env.log.info("page 0x%x of bank %d pushed on its free list with a double-bit error", page, bank)
            return page
        if armed:
            await env.write("LINK_INJECT", 0)
    env.fail(f"no free of a page of bank {bank} was pushed after runs of {CORRUPT_RUNS} one-cell frames")


async def fill_until_cut(env, bank, cuts_before, held):
    """Allocate on held queues until the bank's list is cut, and fail if the bank runs out of pages first.

    A bank with no free page has given every page of its lists, so the corrupted entry cannot stay unread.
    """
    ports = env.geometry.num_ports
    hold_ports(env, range(ports))
    mark = len(env.pages.alloc_log)
    rebuilding = 0
    for round_number in range(FILL_ROUNDS):
        for src in range(ports):
            env.send(env.forwarding.unicast(src, held[(round_number + src) % len(held)], BURST_LENGTH, class_id=0))
        while True:
            await env.cycles(100)
            rebuilding |= await env.read("BANK_REBUILD")
            cuts = await env.read("LIST_CUTS")
            if cuts > cuts_before or env.sources_idle():
                break
        free = await env.read("BANK_FREE", bank)
        if cuts > cuts_before:
            break
        if free == 0:
            env.fail(f"bank {bank} gave every page without a cut of its list")
    else:
        env.fail(f"no list cut after {FILL_ROUNDS} allocation rounds")
    await env.cycles(200)
    rebuilding |= await env.read("BANK_REBUILD")
    taken = [page for _, page in env.pages.alloc_log[mark:]]
    from_bank = sum(1 for page in taken if env.ledger.bank_of(page) == bank)
    env.log.info("bank %d: list cut after %d rounds, %d pages allocated, %d of them from the bank, BANK_FREE %d, "
                 "BANK_REBUILD seen 0x%x, BANK_AWAKE 0x%x", bank, round_number + 1, len(taken), from_bank, free,
                 rebuilding, await env.read("BANK_AWAKE"))
    return rebuilding


@cocotb.test()
async def list_cuts_in_two_banks(dut):
    env = ErrorsEnv(dut, watchdog=3_000_000)
    await env.start()
    geometry = env.geometry
    env.delivered_mark = 0

    # No drain, so that no bank shuts down with a corrupted entry on its list, no scrubber reads, and no wake on
    # bank-slot pressure, so that the banks awake at reset take the first allocations
    await commit_settings(env, SCRUB_INTERVAL=0, DWELL=NO_DRAIN, PRESSURE=NO_PRESSURE)
    env.scheduler.enabled = True
    await warm_up(env, 8 * geometry.num_ports)
    env.delivered_mark = env.model.stats.get("delivered", 0)
    await env.write("LINK_CAPTURE", 0)
    await env.clear_irqs()
    uncorrectable = await env.read("LINK_UNCORRECTABLE")
    cuts = await env.read("LIST_CUTS")

    # Cut each bank awake at reset on purpose, bank 1 first
    findings = Findings(env)
    corrupted = []
    for bank in (1, 0):
        before = await env.read("LIST_CUTS")
        await env.clear_irqs()
        page = await corrupt_free_page(env, bank, CORRUPT_PORT)
        corrupted.append(page)
        rebuilding = await fill_until_cut(env, bank, before, HELD_CUT_PORTS)

        # BANK_REBUILD is read between allocations, so a short rebuild can pass unseen, but never another bank
        if rebuilding & ~(1 << bank):
            findings.fail(f"BANK_REBUILD showed 0x{rebuilding:x} during the cut of bank {bank}")
        elif not rebuilding:
            env.log.info("bank %d: the rebuild started and ended between two reads of BANK_REBUILD", bank)
        findings.expect(f"LIST_CUTS after the cut of bank {bank}", await env.read("LIST_CUTS") - cuts, len(corrupted))
        waited = 0
        while await env.read("BANK_REBUILD"):
            await env.cycles(500)
            waited += 500
            if waited > 100_000:
                env.fail(f"bank {bank} still rebuilt 100,000 cycles after its cut")

        # Every page comes back once the held frames have left
        hold_ports(env, [])
        await env.drain(limit=200_000)
        env.delivered_mark = env.model.stats.get("delivered", 0)
        await env.cycles(COUNTER_DELAY)
        findings.expect(f"BANK_FREE of bank {bank} after its rebuild", await env.read("BANK_FREE", bank),
                        geometry.pages_per_bank)
        findings.expect(f"AUDIT_ALLOCATED after the cut of bank {bank}", await env.read("AUDIT_ALLOCATED"), 0)
        findings.expect(f"FREE_PAGES after the cut of bank {bank}", await env.read("FREE_PAGES"), geometry.num_pages)
        capture = await env.fields("LINK_CAPTURE")
        wanted = {"PAGE": page, "KIND": KIND_LIST_POP, "UNCORRECTABLE": 1, "VALID": 1}
        if capture != wanted:
            findings.fail(f"LINK_CAPTURE {capture} after the cut of bank {bank}, expected {wanted}")
        seen = await env.irqs()
        if not {"LIST_UNCORRECTABLE", "REBUILD_DONE"} <= seen:
            findings.fail(f"IRQ_STATUS {sorted(seen)} after the cut and rebuild of bank {bank}")

    # Both cuts count, once each, and the capture cleared at the second arming holds the second
    await env.cycles(COUNTER_DELAY)
    findings.expect("LIST_CUTS after cuts in two banks", await env.read("LIST_CUTS") - cuts, 2)
    findings.expect("LINK_UNCORRECTABLE after two uncorrectable pops", await env.read("LINK_UNCORRECTABLE")
                    - uncorrectable, 2)
    capture = await env.fields("LINK_CAPTURE")
    wanted = {"PAGE": corrupted[1], "KIND": KIND_LIST_POP, "UNCORRECTABLE": 1, "VALID": 1}
    if capture != wanted:
        findings.fail(f"LINK_CAPTURE {capture}, expected {wanted}")
    seen = await env.irqs()
    if not {"LIST_UNCORRECTABLE", "REBUILD_DONE"} <= seen or seen & {"WALK_UNCORRECTABLE", "RECLAIM_UNCORRECTABLE",
                                                                       "SCRUB_UNCORRECTABLE", "DOUBLE_ALLOC",
                                                                       "DOUBLE_FREE", "AUDIT_MISMATCH"}:
        findings.fail(f"IRQ_STATUS {sorted(seen)} after two list cuts")
    env.log.info("cuts of banks 1 and 0 at pages %s, LINK_CAPTURE %s", [hex(page) for page in corrupted], capture)
    await env.check_pages("after both cuts", 0)
    findings.finish()


@pytest.mark.parametrize("which", ["small"])
def test_top_page_fault_capture(which):
    run_top(which, __file__, "page_fault_capture")


@pytest.mark.xfail(reason="known issue: " + NOT_OBSERVABLE, raises=CheckNotObservable, strict=True)
@pytest.mark.parametrize("which", ["small"])
def test_top_page_faults_in_one_cycle(which):
    # Any other failure of the run fails the test
    try:
        run_top(which, __file__, "page_faults_in_one_cycle")
    except SimulationError as error:
        if NOT_OBSERVABLE in str(error):
            raise CheckNotObservable(NOT_OBSERVABLE) from error
        raise


@pytest.mark.parametrize("which", ["small"])
def test_top_list_cuts_in_two_banks(which):
    run_top(which, __file__, "list_cuts_in_two_banks")
