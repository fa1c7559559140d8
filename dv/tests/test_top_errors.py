# Link errors: free-list cuts and rebuild, broken chains, corrected links and the scrubber

import sys
from pathlib import Path

import cocotb
import pytest

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

from model import ClassProfile, queue_of  # noqa: E402
from model.pages import KIND_LIST_POP, KIND_SCRUB_READ, KIND_WALK_READ, Injection  # noqa: E402
from tb.admission import apply_settings, hold_ports, settings_with  # noqa: E402
from tb.bench import run_top  # noqa: E402
from tb.errors import COUNTER_DELAY, BumpWatch, ErrorsEnv, irq_mask  # noqa: E402
from tb.power import commit_settings  # noqa: E402

SCHEDULED = 7
BURST_LENGTH = 1500
NEAR_CUT = 12
IRQ_DELAY = 4
FILL_ROUNDS = 4
FILL_FRAMES = 56
FILL_CLASSES = 2
CUT_LIMIT = 20_000
WAKE_LIMIT = 20_000

# A dwell longer than the test, so that no bank drains
NO_DRAIN = 0xFFFFFF


async def trigger_push(env, injection, src, dst):
    # Frames through an idle block return more pages to a bank than its cache has room for, so some of
    # their frees are pushed
    hold_ports(env, [])
    for _ in range(40):
        env.send(env.forwarding.unicast(src, dst, env.rng.randint(300, 1000), class_id=1))
        await env.wait_for(env.sources_idle, 5_000, "trigger frame sent")
        await env.cycles(300)
        if not (await env.read("LINK_INJECT")) >> 31:
            break
    await env.wait_fired(injection)


async def use_every_page(env, watch):
    """Wake every bank, keep it awake, and fill the buffer until no bank has a page left in its bump region.

    A bank with pages in its bump region takes them before it pops a list, so a corrupted entry low on its list
    can stay unread however long the held queues allocate.
    """
    geometry = env.geometry
    ports = geometry.num_ports
    everyone = (1 << geometry.num_banks) - 1
    await commit_settings(env, MIN_AWAKE=geometry.num_banks, DWELL=NO_DRAIN)
    start = env.cycle()
    while (awake := await env.read("BANK_AWAKE")) != everyone:
        if env.cycle() - start > WAKE_LIMIT:
            env.fail(f"BANK_AWAKE 0x{awake:x} {WAKE_LIMIT} cycles after MIN_AWAKE was set to {geometry.num_banks}")
        await env.cycles(128)
    env.log.info("every bank awake by cycle %d", env.cycle())

    # Held frames on two classes of every port, with alpha 8, take nearly all pages, then leave
    saved = env.model.settings.copy()
    eager = {class_id: ClassProfile(green_shift=3) for class_id in range(FILL_CLASSES)}
    await apply_settings(env, settings_with(env, profiles=eager))
    for round_number in range(FILL_ROUNDS):
        left = watch.banks_with_never_used()
        env.log.info("fill round %d: never-used pages by bank %s", round_number, left)
        if not left:
            break
        hold_ports(env, range(ports))
        for number in range(FILL_FRAMES * ports):
            env.send(env.forwarding.unicast(number % ports, number // ports % ports, BURST_LENGTH,
                                            class_id=number // (ports * ports) % FILL_CLASSES))
        await env.wait_for(env.sources_idle, 100_000, "fill frames sent")
        await env.cycles(500)
        env.log.info("fill round %d: free_count %d with every port held", round_number, env.free_count())
        hold_ports(env, [])
        await env.drain(limit=100_000)
    left = watch.banks_with_never_used()
    if left:
        env.fail(f"never-used pages left after {FILL_ROUNDS} fill rounds: {left}")
    await apply_settings(env, saved)


async def cut_list(env, variant, held, watch):
    """Allocate from held queues until a pop meets the corrupted entry, and return the cycle o_irq showed it."""
    rng = env.rng
    ports = env.geometry.num_ports
    start = env.cycle()
    hold_ports(env, held)
    await env.write("IRQ_ENABLE", irq_mask("LIST_UNCORRECTABLE"))
    for round_number in range(3):
        for _ in range(30):
            for src in range(ports):
                env.send(env.forwarding.unicast(src, rng.choice(held), BURST_LENGTH, class_id=0))
            for _ in range(60):
                await env.cycles(8)
                if env._irq_high():
                    return env.cycle()
            if env.cycle() - start > CUT_LIMIT:
                env.fail(f"{variant}: the corrupted free-list entry was not popped within {CUT_LIMIT} cycles, "
                         f"never-used pages by bank {watch.banks_with_never_used()}")
        env.log.info("%s: no cut after round %d, draining the held queues and trying again", variant, round_number)
        hold_ports(env, [])
        await env.wait_settled(max(0, CUT_LIMIT - (env.cycle() - start)))
        hold_ports(env, held)
    env.fail(f"{variant}: the corrupted free-list entry was never popped, never-used pages by bank "
             f"{watch.banks_with_never_used()}")


@cocotb.test()
async def list_cut_rebuild(dut):
    env = ErrorsEnv(dut, watchdog=150_000)
    watch = BumpWatch(env)
    await env.start()
    geometry = env.geometry
    ports = geometry.num_ports
    await env.setting("SCRUB_INTERVAL", 0)
    env.scheduler.enabled = True

    # Pages through the awake banks, so that the free lists hold pages
    env.log.info("warm-up: random traffic until the free lists hold pages")
    env.random_frames(20 * ports)
    await env.drain(limit=100_000)

    held = [0, 1, 2]
    others = [3, 4, 5]
    variants = ("allocations only", "frees into the bank", "pops on both lists")
    for number, variant in enumerate(variants, 1):
        env.log.info("cut %d (%s): a double-bit error on the next free-list push", number, variant)
        if variant == "pops on both lists":
            await use_every_page(env, watch)
        await env.clear_irqs()
        stop = None
        if variant != "allocations only":
            # Frames in flight hold pages of every bank, and their walkers free them through the cut and the rebuild
            gap = 12 if variant == "frees into the bank" else 6
            stop = env.background(gap, destinations=others, longest=700)
            await env.cycles(1_500)
        injection = Injection("push", True)
        await env.arm(injection)
        if stop is None:
            await trigger_push(env, injection, 4, 5)
            await env.drain(limit=60_000)
        else:
            await env.wait_fired(injection)

        # Pops of held allocations reach the corrupted entry, which cuts the bank's lists
        mark_free = len(env.pages.free_log)
        mark_alloc = len(env.pages.alloc_log)
        seen = await cut_list(env, variant, held, watch)
        rebuilding = await env.read("BANK_REBUILD")
        status = await env.fields("STATUS")
        banks = [bank for bank in range(geometry.num_banks) if rebuilding >> bank & 1]
        env.log.info("cut %d: o_irq at cycle %d, BANK_REBUILD 0x%x, STATUS %s", number, seen, rebuilding, status)
        if len(banks) != 1 or not status["REBUILD"]:
            env.fail(f"cut {number}: BANK_REBUILD 0x{rebuilding:x} and STATUS.REBUILD {status['REBUILD']} after a cut")
        bank = banks[0]
        never_used = watch.never_used(bank)
        env.log.info("cut %d: %d never-used pages in bank %d, BANK_AWAKE 0x%x", number, never_used, bank,
                     await env.read("BANK_AWAKE"))
        if variant == "pops on both lists" and never_used:
            env.fail(f"cut {number}: bank {bank} has {never_used} never-used pages, which every bank had used up "
                     "before the arming")

        # The rebuild ends with its own interrupt, which may already be set when it is enabled
        await env.write("IRQ_ENABLE", irq_mask("REBUILD_DONE"))
        enabled = env.cycle()
        done = await env.wait_irq(100_000, f"cut {number}: REBUILD_DONE")
        if stop is not None:
            stop()
        await env.write("IRQ_ENABLE", 0)
        frees = [(cycle, page) for cycle, _, page in env.pages.free_log[mark_free:] if env.ledger.bank_of(page) == bank]
        allocs = [cycle for cycle, page in env.pages.alloc_log[mark_alloc:] if env.ledger.bank_of(page) == bank]
        near = sum(1 for cycle, _ in frees if seen - NEAR_CUT <= cycle <= seen)
        during = sum(1 for cycle, _ in frees if seen < cycle <= done)
        env.log.info("cut %d in bank %d: rebuild done by cycle %d (%d cycles), frees into the bank %d in the %d "
                     "cycles before the interrupt and %d during the rebuild", number, bank, done, done - seen, near,
                     NEAR_CUT, during)

        # The bank gives no page until its rebuild ends, which is known to the cycle only if the interrupt rose late
        if done > enabled + IRQ_DELAY:
            taken = [cycle for cycle in allocs if seen < cycle <= done - 2 * IRQ_DELAY]
            if taken:
                env.fail(f"cut {number}: {len(taken)} pages of bank {bank} allocated during its rebuild, first at "
                         f"cycle {taken[0]}")
        else:
            env.log.info("cut %d: the rebuild ended before its interrupt was enabled, so allocations from the bank "
                         "during it are not checked", number)
        env.cut_report = getattr(env, "cut_report", []) + [(variant, bank, near, during)]

        # Traffic goes on, and every page comes back once it is quiet
        hold_ports(env, [])
        env.random_frames(10 * ports)
        await env.drain(limit=120_000)
        capture = await env.fields("LINK_CAPTURE")
        env.log.info("cut %d: LINK_CAPTURE %s", number, capture)
        if capture["KIND"] != KIND_LIST_POP or not capture["UNCORRECTABLE"] or not capture["VALID"] \
                or env.ledger.bank_of(capture["PAGE"]) != bank:
            env.fail(f"cut {number}: LINK_CAPTURE {capture}, expected an uncorrectable pop in bank {bank}")
        await env.expect_irqs(["LIST_UNCORRECTABLE", "REBUILD_DONE"],
                              absent=["WALK_UNCORRECTABLE", "RECLAIM_UNCORRECTABLE", "SCRUB_UNCORRECTABLE"])
        await env.expect_counter("LIST_CUTS", number)
        await env.expect_counter("LINK_UNCORRECTABLE", number)
        await env.expect_counter("BANK_REBUILD", 0)
        await env.expect_counter("BANK_FREE", geometry.pages_per_bank, bank)
        await env.check_pages(f"after cut {number}", 0)

    for variant, bank, near, during in env.cut_report:
        env.log.info("%s: bank %d, %d frees just before the cut, %d during the rebuild", variant, bank, near, during)
    if watch.excess:
        env.fail(f"banks gave more pages from their bump region than they hold, first (cycle, bank) {watch.excess[0]}")
    env.finish()


async def walker_error(env, label, src, destinations, cells, at, class_id=0, held=()):
    """A frame with a broken link read by its walkers. Return the pages it leaves."""
    geometry = env.geometry
    aborted = [await env.read("TX_ABORTED", port) for port in destinations]
    uncorrectable = await env.read("LINK_UNCORRECTABLE")
    await env.clear_irqs()
    spec, pages, frame = await env.injected_frame(src, destinations, cells, at, class_id=class_id, held=held)
    leaked = await env.release_broken(frame, destinations, held=held)
    await env.cycles(COUNTER_DELAY)

    # One count per walker read of the link, and one for reclaim when the frame is released whole
    shared = len(destinations) > 1
    await env.expect_counter("LINK_UNCORRECTABLE", uncorrectable + frame.uncorrectable_reads())
    for port, before in zip(destinations, aborted):
        await env.expect_counter("TX_ABORTED", before + 1, port)
    await env.expect_capture(pages[at], KIND_WALK_READ, True)
    wanted = ["WALK_UNCORRECTABLE"] + (["RECLAIM_UNCORRECTABLE"] if shared else [])
    await env.expect_irqs(wanted, absent=[] if shared else ["RECLAIM_UNCORRECTABLE"])
    env.log.info("%s: %d pages left by a frame of %d cells broken at cell %d, %s, on the %s build", label, len(leaked),
                 cells, at, "shared" if shared else "lone", geometry.name)
    return leaked


@cocotb.test()
async def walk_uncorrectable(dut):
    env = ErrorsEnv(dut, watchdog=800_000)
    await env.start()
    ports = env.geometry.num_ports
    await env.setting("SCRUB_INTERVAL", 0)
    env.scheduler.enabled = True

    # A lone walker, then two walkers and reclaim on one broken chain
    lone = await walker_error(env, "lone walker", 1, [4], 10, 3)
    await env.check_pages("after the lone walker", len(lone))
    shared = await walker_error(env, "multicast", 2, [0, 3], 12, 5)
    leaked = len(lone) + len(shared)
    await env.check_pages("after the multicast frame", leaked)

    # Traffic goes on around the pages left behind
    env.log.info("random traffic with %d pages left for the sweep", leaked)
    env.set_backpressure(0.7)
    env.random_frames(12 * ports)
    await env.drain_leaving(leaked, leaked, limit=100_000)
    env.set_backpressure(1.0)
    await env.check_pages("before the sweep", leaked)

    # The sweep frees exactly those pages
    status = await env.sweep("recovery")
    if status["FREED"] != leaked:
        env.fail(f"sweep freed {status['FREED']} pages, {leaked} were left behind")
    await env.check_pages("after the sweep", 0)
    env.random_frames(6 * ports)
    await env.drain(limit=60_000)
    await env.check_clean("end")
    env.finish()


@cocotb.test()
async def uncorrectable_reservations(dut):
    env = ErrorsEnv(dut, watchdog=1_500_000)
    await env.start()
    geometry = env.geometry
    ports = geometry.num_ports
    rng = env.rng
    await env.setting("SCRUB_INTERVAL", 0)

    # Reservations take every page that the shared pool and the commit margin leave
    shared_size = 3000
    scheduled_ports = [2, 3, 4, 5]
    reserved = (geometry.num_pages - 512 - shared_size) // len(scheduled_ports)
    queues = {queue_of(port, SCHEDULED): reserved for port in scheduled_ports}
    eager = {0: ClassProfile(green_shift=3), 1: ClassProfile(green_shift=3)}
    await apply_settings(env, settings_with(env, reservations=queues, shared_size=shared_size, profiles=eager))
    env.scheduler.enabled = True

    # Long best-effort frames lose their chains early and return all their charges, leaving more than the margin
    leaked = 0
    for number in range(3):
        pages = await walker_error(env, f"long best-effort frame {number}", 1, [1], 250, 2, class_id=2)
        leaked += len(pages)
    await env.check_pages("after the broken frames", leaked)

    # Best effort with alpha 8 on four held queues fills the shared pool
    congested = [0, 1]
    hold_ports(env, congested)
    env.log.info("best effort fills queues of classes 0 and 1 on ports %s, shared pool %d pages", congested,
                 shared_size)
    for number in range(shared_size // 24 + 8):
        env.send(env.forwarding.unicast(rng.randrange(ports), congested[number % 2], 1536, class_id=number // 2 % 2))
    await env.wait_for(env.sources_idle, 200_000, "congesting frames sent")
    await env.cycles(1_000)

    # Scheduled queues then fill to their reservations while the best-effort queues stay full
    hold_ports(env, congested + scheduled_ports)
    cells = 30
    frames = reserved // cells
    for number in range(frames):
        for port in scheduled_ports:
            env.send(env.forwarding.unicast(rng.choice(congested), port, cells * 64, class_id=SCHEDULED))
    await env.wait_for(env.sources_idle, 200_000, "scheduled frames sent")
    await env.cycles(1_000)
    stall = await env.read("STALL_CYCLES")
    env.log.info("%d pages leaked, %d scheduled frames of %d cells on each of %d queues, STALL_CYCLES %d, "
                 "free_count %d", leaked, frames, cells, len(scheduled_ports), stall, env.free_count())

    # Every scheduled frame within its reservation leaves, and the rest drains
    hold_ports(env, [])
    await env.drain_leaving(leaked, leaked, limit=300_000)
    scheduled = [d for d in env.model.deliveries if d.copy.class_id == SCHEDULED]
    if len(scheduled) != frames * len(scheduled_ports):
        env.fail(f"{len(scheduled)} scheduled frames delivered of {frames * len(scheduled_ports)}")
    await env.sweep("recovery")
    await env.check_pages("after the sweep", 0)
    env.finish()


async def scrub_until(env, passes, limit=400_000):
    start = await env.read("SCRUB_PASSES")
    began = env.cycle()
    while True:
        current = await env.read("SCRUB_PASSES")
        if current >= start + passes:
            return current
        if env.cycle() - began > limit:
            env.fail(f"SCRUB_PASSES went from {start} to {current} in {limit} cycles")
        await env.cycles(512)


@cocotb.test()
async def link_corrected(dut):
    env = ErrorsEnv(dut, watchdog=1_500_000)
    await env.start()
    await env.setting("SCRUB_INTERVAL", 0)
    env.scheduler.enabled = True
    corrected = 0

    # A walker corrects the link inline, and every read of the entry counts
    for label, src, destinations, cells, at in (("unicast", 1, [4], 9, 2), ("multicast", 2, [0, 3], 7, 4)):
        await env.clear_irqs()
        spec, pages, _ = await env.injected_frame(src, destinations, cells, at, double=False)
        await env.release(destinations)
        await env.cycles(COUNTER_DELAY)
        corrected += len(destinations) + (1 if len(destinations) > 1 else 0)
        await env.expect_counter("LINK_CORRECTED", corrected)
        await env.expect_counter("LINK_UNCORRECTABLE", 0)
        await env.expect_capture(pages[at], KIND_WALK_READ, False)
        await env.expect_irqs(["LINK_CORRECTED"], absent=["WALK_UNCORRECTABLE", "RECLAIM_UNCORRECTABLE"])
        await env.drain(limit=30_000)
        env.log.info("%s: single-bit error corrected inline, LINK_CORRECTED %d", label, corrected)

    # Freed pages that went to a cache keep their corrupted entries until written again, so scrub them first
    await env.setting("SCRUB_INTERVAL", 1)
    await scrub_until(env, 2)
    await env.setting("SCRUB_INTERVAL", 0)
    await env.cycles(COUNTER_DELAY)
    stale = await env.read("LINK_CORRECTED") - corrected
    env.log.info("%d corrupted entries of freed pages found by the scrubber, %d write-backs", stale,
                 env.link_accesses("scrub_write"))
    if not 0 <= stale <= 2:
        env.fail(f"the scrubber found {stale} corrected errors where at most 2 entries were left corrupted")
    corrected += stale

    # The scrubber finds a held frame's error and writes the entry back once
    env.log.info("scrubber against a single-bit error in a held frame")
    spec, pages, _ = await env.injected_frame(1, [5], 8, 3, double=False)
    writes = env.link_accesses("scrub_write")
    await env.clear_irqs()
    await env.write("LINK_CAPTURE", 0)
    await env.setting("SCRUB_INTERVAL", 1)
    passes = await scrub_until(env, 2)
    corrected += 1
    await env.cycles(COUNTER_DELAY)
    await env.expect_counter("LINK_CORRECTED", corrected)
    await env.expect_capture(pages[3], KIND_SCRUB_READ, False)
    written = env.link_accesses("scrub_write") - writes
    env.log.info("scrubber: %d passes, %d write-backs", passes, written)
    if written != 1:
        env.fail(f"{written} scrubber write-backs for one single-bit error")

    # A later pass and the walker read the corrected entry and count nothing
    await scrub_until(env, 1)
    await env.setting("SCRUB_INTERVAL", 0)
    await env.release([5])
    await env.cycles(COUNTER_DELAY)
    await env.expect_counter("LINK_CORRECTED", corrected)
    if env.link_accesses("scrub_write") - writes != 1:
        env.fail("the scrubber wrote the corrected entry back again")
    await env.drain(limit=30_000)

    # A double-bit error found by the scrubber is counted and left as it is
    env.log.info("scrubber against a double-bit error in a held frame")
    spec, pages, frame = await env.injected_frame(1, [5], 8, 3, double=True)
    writes = env.link_accesses("scrub_write")
    await env.clear_irqs()
    await env.setting("SCRUB_INTERVAL", 1)
    await scrub_until(env, 1)
    await env.setting("SCRUB_INTERVAL", 0)
    await env.cycles(COUNTER_DELAY)
    await env.expect_capture(pages[3], KIND_SCRUB_READ, True)
    await env.expect_irqs(["SCRUB_UNCORRECTABLE"])
    scrubbed = await env.read("LINK_UNCORRECTABLE")
    if scrubbed < 1 or env.link_accesses("scrub_write") != writes:
        env.fail(f"LINK_UNCORRECTABLE {scrubbed} and {env.link_accesses('scrub_write') - writes} write-backs after "
                 "the scrubber met a double-bit error")
    leaked = await env.release_broken(frame, [5])
    await env.cycles(COUNTER_DELAY)
    await env.expect_counter("LINK_UNCORRECTABLE", scrubbed + 1)
    await env.sweep("recovery")
    await env.check_pages("end", 0)
    env.log.info("%d pages recovered after the scrubbed double-bit error", len(leaked))
    env.finish()


@cocotb.test()
async def scrub_random_state(dut):
    env = ErrorsEnv(dut, watchdog=2_000_000)
    await env.start()
    ports = env.geometry.num_ports
    env.scheduler.enabled = True
    env.scheduler.request_share = 0.7
    env.set_backpressure(0.8)

    # From random memory contents, with the scrubber at its shortest interval, no error is reported
    for round_number in range(2):
        await env.setting("SCRUB_INTERVAL", 1)
        env.log.info("round %d: random traffic with the scrubber reading every cycle", round_number)
        env.random_frames(25 * ports)
        await env.drain(limit=200_000)
        await scrub_until(env, 2)
        await env.cycles(COUNTER_DELAY)
        passes = await env.read("SCRUB_PASSES")
        env.log.info("round %d: %d scrubber passes, %d scrub reads", round_number, passes,
                     env.link_accesses("scrub_read"))
        await env.expect_counter("LINK_CORRECTED", 0)
        await env.expect_counter("LINK_UNCORRECTABLE", 0)
        await env.expect_irqs([], absent=["LINK_CORRECTED", "SCRUB_UNCORRECTABLE", "WALK_UNCORRECTABLE",
                                          "LIST_UNCORRECTABLE", "RECLAIM_UNCORRECTABLE"])
        if env.link_accesses("scrub_write"):
            env.fail(f"{env.link_accesses('scrub_write')} scrubber write-backs with no error injected")
        await env.check_clean(f"round {round_number}")
        if round_number == 0:
            # Link entries above the new bump pointers hold what the last round left
            await env.core_reset()

    # Corrected links written back while chain writes and pushes reuse the same entries
    env.log.info("single-bit errors on chain writes and pushes with the scrubber reading every cycle")
    stop = env.background(24)
    injected = 0
    for number in range(16):
        injection = Injection("chain" if number % 2 == 0 else "push", False)
        await env.arm(injection)
        await env.wait_fired(injection, limit=50_000)
        injected += 1
        await env.cycles(env.rng.randint(50, 400))
    stop()
    await env.drain(limit=200_000)
    await env.cycles(COUNTER_DELAY)
    corrected = await env.read("LINK_CORRECTED")
    env.log.info("%d single-bit errors injected under traffic: LINK_CORRECTED %d, %d write-backs", injected, corrected,
                 env.link_accesses("scrub_write"))
    await env.expect_counter("LINK_UNCORRECTABLE", 0)
    if not corrected:
        env.fail("no single-bit error was counted")
    await env.check_pages("end", 0)
    env.finish()


@pytest.mark.parametrize("which", ["small"])
def test_top_list_cut_rebuild(which):
    run_top(which, __file__, "list_cut_rebuild")


@pytest.mark.parametrize("which", ["small", "large"])
def test_top_walk_uncorrectable(which):
    run_top(which, __file__, "walk_uncorrectable")


@pytest.mark.parametrize("which", ["small"])
def test_top_uncorrectable_reservations(which):
    run_top(which, __file__, "uncorrectable_reservations")


@pytest.mark.parametrize("which", ["small"])
def test_top_link_corrected(which):
    run_top(which, __file__, "link_corrected")


@pytest.mark.parametrize("which", ["small"])
def test_top_scrub_random_state(which):
    run_top(which, __file__, "scrub_random_state")
