# Reclaim share of link slots under full walker load

import sys
from pathlib import Path

import cocotb
import pytest

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

from model import queue_of  # noqa: E402
from model.geometry import CELL_BYTES, LINK_KINDS, LINK_SCRUB_KINDS, cells_of  # noqa: E402
from tb.admission import check_idle_accounts, hold_ports, register, registers  # noqa: E402
from tb.bench import run_top  # noqa: E402
from tb.flush import hold_queues  # noqa: E402
from tb.power import commit_settings  # noqa: E402
from tb.review_env import FINISH_MARGIN, ReviewEnv  # noqa: E402

RECLAIM_SHARE = 4
LINK_READ_LATENCY = 2
FRAME_CELLS = 200
FRAMES_PER_PAIR = 3
CLASS_ID = 2
BUSY_MARGIN = 16
WINDOW_SHARES = 16
FULL_RATE = 1 / 8
LOAD_SHARE = 0.8
LOAD_FRAME_CELLS = 40
LOAD_FRAMES_PER_PAIR = 6
BACKGROUND_CLASS = 1
BACKGROUND_LENGTHS = (64, 200, 700, 1500)
BACKGROUND_CYCLES = 3_000
CHAIN_MARGIN = 8

# Lowest wake mark the commit check takes with the reset wake latency, no pressure wake, and no drain
LOW_WAKE_MARK = 133
NO_PRESSURE = 0xFFFF << 16 | 0xFFFF
LONG_DWELL = 0xFFFFFF

# One chain at a time can issue its next read only after the previous one returns, so the slowest reclaim that keeps
# its share frees one page in RECLAIM_SHARE cycles plus that turn-around
GUARANTEED_RATE = 1 / (RECLAIM_SHARE + LINK_READ_LATENCY + 1)


def released_at(env, frames):
    """Cycle by which each multicast frame whose copies have both left has been handed to reclaim, with its pages."""
    by_frame = {}
    for delivery in env.model.deliveries:
        if id(delivery.copy.frame) in frames:
            by_frame.setdefault(id(delivery.copy.frame), []).append(delivery)
    releases = []
    for deliveries in by_frame.values():
        if len(deliveries) == len(deliveries[0].copy.frame.copies):
            last = max(delivery.last_cycle for delivery in deliveries)
            releases.append((last + FINISH_MARGIN, cells_of(len(deliveries[0].copy.expected))))
    return sorted(releases)


@cocotb.test()
async def reclaim_share_under_walker_load(dut):
    env = ReviewEnv(dut, watchdog=400_000)
    await env.start()
    geometry = env.geometry
    ports = geometry.num_ports
    reclaim_source = ports

    # Commit the reclaim share
    await register(env, "RECLAIM_SHARE", value=RECLAIM_SHARE)
    status = await registers(env).commit()
    active = await register(env, "ACTIVE_RECLAIM_SHARE")
    env.log.info("RECLAIM_SHARE %d committed, COMMIT_STATUS 0x%08x, active %d", RECLAIM_SHARE, status, active)
    if active != RECLAIM_SHARE:
        env.fail(f"ACTIVE_RECLAIM_SHARE reads {active} after committing {RECLAIM_SHARE}")

    # Pairs of ports read the same long frames side by side, so neither walker is lone and every frame goes whole
    # to reclaim when the later copy ends
    env.scheduler.enabled = True
    hold_ports(env, range(ports))
    pairs = [(port, port + 1) for port in range(0, ports - 1, 2)]
    frames = set()
    for number, (first, second) in enumerate(pairs):
        src = (second + 1 + number) % ports
        for _ in range(FRAMES_PER_PAIR):
            spec = env.forwarding.frame(src, 1 << first | 1 << second, FRAME_CELLS * CELL_BYTES - 3,
                                        class_id=CLASS_ID)
            env.send(spec)
    env.log.info("queueing %d frames of %d cells on %d port pairs", FRAMES_PER_PAIR * len(pairs), FRAME_CELLS,
                 len(pairs))
    await env.wait_for(env.sources_idle, 200_000, "frames queued")
    await env.cycles(400)
    for queue in env.model.queues:
        for copies in queue.values():
            frames.update(id(copy.frame) for copy in copies)

    # Every port released in one cycle, egress ready throughout
    frees_before = len(env.pages.free_log)
    reads_before = len(env.pages.read_log)
    counters_before = env.counters()
    start = env.cycle()
    hold_ports(env, [])
    await env.wait_for(lambda: all(not any(queue.values()) for queue in env.model.queues)
                       and not any(env.model.grants), 200_000, "every copy sent", step=64)
    end = env.cycle()
    await env.cycles(4000)
    counters_after = env.counters()

    # Walker load
    span = end - start
    reads = [0] * ports
    for cycle, port, _ in env.pages.read_log[reads_before:]:
        if cycle < end:
            reads[port] += 1
    rates = [count / span for count in reads]
    env.log.info("walker reads per cycle over %d cycles: %s (full rate %.3f)", span,
                 " ".join(f"{rate:.3f}" for rate in rates), FULL_RATE)
    slow = [port for port, rate in enumerate(rates) if any(port in pair for pair in pairs)
            and rate < LOAD_SHARE * FULL_RATE]
    if slow:
        env.fail(f"walkers of ports {slow} read below {LOAD_SHARE:.0%} of the full rate, so the load was not reached")

    # Cycles in which reclaim surely had pages to free. A frame counts as handed over at its latest, so released
    # pages less every reclaim free so far is a lower bound of its backlog.
    frees = [cycle for cycle, source, _ in env.pages.free_log[frees_before:] if source == reclaim_source]
    walker_frees = [cycle for cycle, source, _ in env.pages.free_log[frees_before:] if source != reclaim_source]
    releases = released_at(env, frames)
    env.log.info("%d frames handed to reclaim, %d pages, %d reclaim frees and %d walker frees after the release",
                 len(releases), sum(pages for _, pages in releases), len(frees), len(walker_frees))
    if walker_frees:
        env.fail(f"walkers freed {len(walker_frees)} pages, so some frames did not go whole to reclaim")
    busy_cycles = 0
    busy_frees = 0
    windows = []
    window = WINDOW_SHARES * RECLAIM_SHARE
    released = 0
    freed_total = 0
    release_index = 0
    free_index = 0
    run_frees = []
    for cycle in range(start, env.cycle()):
        while release_index < len(releases) and releases[release_index][0] <= cycle:
            released += releases[release_index][1]
            release_index += 1
        freed = 0
        while free_index < len(frees) and frees[free_index] == cycle:
            freed += 1
            free_index += 1
        busy = released - freed_total - freed >= BUSY_MARGIN
        freed_total += freed
        if not busy:
            run_frees = []
            continue
        busy_cycles += 1
        busy_frees += freed
        run_frees.append(freed)
        if len(run_frees) == window:
            windows.append(sum(run_frees))
            run_frees = []

    if not busy_cycles or not windows:
        env.fail(f"reclaim never had a backlog of {BUSY_MARGIN} pages for a window of {window} cycles, so the "
                 f"share was not measured")
    rate = busy_frees / busy_cycles
    least = min(windows)
    need = int(window * GUARANTEED_RATE) - 1
    links = {kind: counters_after["links"][kind] - counters_before["links"][kind] for kind in LINK_KINDS}
    measured = counters_after["cycles"] - counters_before["cycles"]
    env.log.info("link accesses per cycle by kind over %d cycles: %s", measured,
                 ", ".join(f"{kind} {count / measured:.3f}" for kind, count in links.items()))
    env.log.info("reclaim frees per cycle with a backlog: %.3f over %d cycles (share 1/%d = %.3f, with the read "
                 "turn-around %.3f); fewest in a window of %d cycles: %d, need %d", rate, busy_cycles,
                 RECLAIM_SHARE, 1 / RECLAIM_SHARE, GUARANTEED_RATE, window, least, need)
    if rate < GUARANTEED_RATE:
        env.fail(f"reclaim freed {rate:.3f} pages per cycle with a backlog, below its guaranteed {GUARANTEED_RATE:.3f}")
    if least < need:
        env.fail(f"reclaim freed {least} pages in a window of {window} cycles with a backlog, below {need}")

    # Quiet totals
    await env.drain(limit=100_000)
    await check_idle_accounts(env)
    env.log.info("reclaim share: %s", env.model.stats)


class LinkLoad:
    """Counts the link accesses of each bank by kind at every edge, while running."""

    def __init__(self, env):
        self.env = env
        self.banks = env.geometry.num_banks
        self.counts = [[0] * len(LINK_KINDS) for _ in range(self.banks)]
        self.cycles = 0
        self.reclaim_reads = []
        self.free_blocked = []
        self.running = True
        cocotb.start_soon(self._run())

    async def _run(self):
        env = self.env
        top = env.top
        reclaim = env.geometry.num_ports
        reclaim_code = LINK_KINDS.index("reclaim_read")
        while self.running:
            await env.edge
            valid = top.link_access_valid.value
            if not valid.is_resolvable:
                continue
            self.cycles += 1
            cycle = env.cycle()

            # Reclaim's free request held without being taken
            if int(top.free_valid.value) >> reclaim & 1 and not int(top.free_ready.value) >> reclaim & 1:
                self.free_blocked.append(cycle)
            valid = int(valid)
            if not valid:
                continue
            kinds = int(top.link_access_kind.value)
            for bank in range(self.banks):
                if valid >> bank & 1:
                    kind = kinds >> (3 * bank) & 7
                    self.counts[bank][kind] += 1
                    if kind == reclaim_code:
                        self.reclaim_reads.append((cycle, bank))

    def between(self, first, last):
        """Reclaim link reads and cycles with reclaim's free held back, between two cycles."""
        reads = sum(1 for cycle, _ in self.reclaim_reads if first < cycle < last)
        blocked = sum(1 for cycle in self.free_blocked if first < cycle < last)
        return reads, blocked

    def busy(self, bank, scrub=True):
        kinds = [code for code, kind in enumerate(LINK_KINDS) if scrub or kind not in LINK_SCRUB_KINDS]
        return sum(self.counts[bank][code] for code in kinds) / max(1, self.cycles)


def frame_pages(env, ports):
    """Pages of each walked frame in chain order, by head page, from the data reads of the walkers. A port's
    reads move to its next walk at that walk's head page."""
    frames = {}
    for port in ports:
        walks = [walk for walk in env.pages.walks if walk.port == port]
        current = -1
        pages = None
        for _, reader, page in env.pages.read_log:
            if reader != port:
                continue
            if current + 1 < len(walks) and page == walks[current + 1].head:
                current += 1
                pages = [page] if page not in frames else None
                if pages is not None:
                    frames[page] = pages
                continue
            if pages is not None:
                pages.append(page)
    return frames


def chain_gaps(frees, frames):
    """For each frame freed by reclaim, the longest wait between two of its frees and the chains in progress then.

    frees holds (cycle, page) of reclaim. A frame is in progress from its first to its last free.
    """
    owner = {page: head for head, pages in frames.items() for page in pages}
    by_frame = {}
    for cycle, page in frees:
        head = owner.get(page)
        if head is not None:
            by_frame.setdefault(head, []).append(cycle)
    spans = {head: (cycles[0], cycles[-1]) for head, cycles in by_frame.items()}
    gaps = []
    for head, cycles in by_frame.items():
        for earlier, later in zip(cycles, cycles[1:]):
            active = sum(1 for first, last in spans.values() if first <= later and last >= earlier)
            gaps.append((later - earlier, active, head, later))
    unowned = sum(1 for _, page in frees if page not in owner)
    return gaps, spans, unowned


@cocotb.test()
async def reclaim_share_under_link_load(dut):
    env = ReviewEnv(dut, watchdog=600_000)
    await env.start()
    geometry = env.geometry
    ports = geometry.num_ports
    reclaim_source = ports

    # Two awake banks that stay two, the scrubber reading every cycle, and a small reclaim share
    await commit_settings(env, RECLAIM_SHARE=RECLAIM_SHARE, SCRUB_INTERVAL=1, WAKE_MARK=LOW_WAKE_MARK,
                          PRESSURE=NO_PRESSURE, DWELL=LONG_DWELL)

    # Long multicast frames on port pairs, one frame at a time so each is stored whole before the next
    env.scheduler.enabled = True
    hold_ports(env, range(ports))
    pairs = [(port, port + 1) for port in range(0, ports - 1, 2)]
    for round_number in range(LOAD_FRAMES_PER_PAIR):
        for number, (first, second) in enumerate(pairs):
            src = (second + 1 + number) % ports
            env.send(env.forwarding.frame(src, 1 << first | 1 << second, LOAD_FRAME_CELLS * CELL_BYTES - 3,
                                          class_id=CLASS_ID))
    await env.wait_for(env.sources_idle, 200_000, "frames queued")
    await env.cycles(400)
    frames = set()
    for queue in env.model.queues:
        for copies in queue.values():
            frames.update(id(copy.frame) for copy in copies)
    env.log.info("%d frames of %d cells queued on %d port pairs, BANK_AWAKE 0x%x", len(frames), LOAD_FRAME_CELLS,
                 len(pairs), await register(env, "BANK_AWAKE"))

    # Line-rate ingress into held best-effort queues adds chain writes and list traffic while the walkers read
    hold_ports(env, [])
    hold_queues(env, [queue_of(port, BACKGROUND_CLASS) for port in range(ports)])

    def make_frame(port, number):
        return env.forwarding.unicast(port, (port + 1 + number) % ports, env.rng.choice(BACKGROUND_LENGTHS),
                                      class_id=BACKGROUND_CLASS)

    load = LinkLoad(env)
    frees_before = len(env.pages.free_log)
    start = env.cycle()
    background = cocotb.start_soon(env.line_rate(make_frame, None, until=start + BACKGROUND_CYCLES))
    multicast = [queue_of(port, CLASS_ID) for port in range(ports)]
    await env.wait_for(lambda: all(not any(env.model.queues[queue].values()) for queue in multicast)
                       and not any(env.model.grants), 200_000, "every multicast copy sent", step=64)
    end = env.cycle()

    # Link load of the awake banks while the walkers read
    awake = await register(env, "BANK_AWAKE")
    for bank in range(geometry.num_banks):
        if awake >> bank & 1:
            counts = {kind: load.counts[bank][code] for code, kind in enumerate(LINK_KINDS)}
            env.log.info("bank %d: link busy %.3f of %d cycles, %.3f without the scrubber, by kind %s", bank,
                         load.busy(bank), load.cycles, load.busy(bank, scrub=False), counts)
    lost = await background
    await env.cycles(4000)
    load.running = False

    # Reclaim frees against its share over the cycles with a backlog
    frees = [(cycle, page) for cycle, source, page in env.pages.free_log[frees_before:] if source == reclaim_source]
    releases = released_at(env, frames)
    released = 0
    freed = 0
    release_index = 0
    free_index = 0
    busy_cycles = 0
    busy_frees = 0
    for cycle in range(start, env.cycle()):
        while release_index < len(releases) and releases[release_index][0] <= cycle:
            released += releases[release_index][1]
            release_index += 1
        now = 0
        while free_index < len(frees) and frees[free_index][0] == cycle:
            now += 1
            free_index += 1
        if released - freed - now >= BUSY_MARGIN:
            busy_cycles += 1
            busy_frees += now
        freed += now
    rate = busy_frees / busy_cycles if busy_cycles else 0.0
    env.log.info("reclaim: %d frees, %.3f per cycle over %d cycles with a backlog of %d pages (guaranteed %.3f), "
                 "%d frames lost at the MACs", len(frees), rate, busy_cycles, BUSY_MARGIN, GUARANTEED_RATE, lost)

    # The longest wait of each chain between two frees, against one share per chain in progress. Cycles in which
    # reclaim's free was held back at the free port are left out, because the share is of link slots.
    walked = frame_pages(env, [port for pair in pairs for port in pair])
    gaps, spans, unowned = chain_gaps(frees, walked)
    per_chain = RECLAIM_SHARE + LINK_READ_LATENCY + 1
    waits = []
    for gap, active, head, cycle in gaps:
        reads, blocked = load.between(cycle - gap, cycle)
        waits.append((gap - blocked, gap, active, head, cycle, reads))
    waits.sort(reverse=True)
    late = [wait for wait in waits if wait[0] > wait[2] * per_chain + CHAIN_MARGIN]
    env.log.info("reclaim chains: %d frames, %d frees of pages no walker read, %d waits over the chains in progress "
                 "x %d + %d", len(spans), unowned, len(late), per_chain, CHAIN_MARGIN)
    for wait, gap, active, head, cycle, reads in waits[:4]:
        env.log.info("chain of head 0x%x: %d cycles without a free up to cycle %d, %d of them with the free port "
                     "open, %d chains in progress, %d reclaim link reads meanwhile", head, gap, cycle, wait, active,
                     reads)

    if not busy_cycles:
        env.fail(f"reclaim never had a backlog of {BUSY_MARGIN} pages, so its share was not measured")
    if rate < GUARANTEED_RATE:
        env.fail(f"reclaim freed {rate:.3f} pages per cycle with a backlog, below its guaranteed {GUARANTEED_RATE:.3f}")
    if late:
        wait, gap, active, head, cycle, _ = late[0]
        env.fail(f"reclaim chain of head 0x{head:x} waited {wait} cycles with the free port open for its next free "
                 f"up to cycle {cycle} with {active} chains in progress, over {active} x {per_chain} + {CHAIN_MARGIN}")

    # Quiet totals
    hold_queues(env, [])
    await commit_settings(env, SCRUB_INTERVAL=0)
    await env.drain(limit=200_000)
    await check_idle_accounts(env)
    env.log.info("reclaim share under link load: %s", env.model.stats)


@pytest.mark.parametrize("which", ["small"])
def test_top_reclaim_share(which):
    run_top(which, __file__, "reclaim_share_under_walker_load")


@pytest.mark.parametrize("which", ["small"])
def test_top_reclaim_share_link_load(which):
    run_top(which, __file__, "reclaim_share_under_link_load")
