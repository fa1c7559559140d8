# Link memory unit tests

import cocotb

from link_bench import (
    CHAIN_WRITE,
    INJECT_ARM,
    INJECT_DOUBLE,
    INJECT_NEXT_CHAIN,
    INJECT_NEXT_PUSH,
    LIST_POP,
    RECLAIM_READ,
    SCRUB_READ,
    SCRUB_WRITE,
    WALK_READ,
    CheckError,
    LinkBench,
)

RANDOM_CYCLES = 3000


def used_indices(bench, count):
    """A few entries per bank, so that requests collide often."""
    count = min(count, bench.pages_per_bank)
    return {bank: bench.rng.sample(range(bench.pages_per_bank), count) for bank in range(bench.banks)}


async def fill(bench, used):
    """Write every used entry once through the free-list port."""
    todo = {bank: list(indices) for bank, indices in used.items() if bench.bank_on[bank]}

    def policy(bench):
        for bank, indices in todo.items():
            if bench.list_req[bank] is None and indices:
                index = indices.pop()
                null = bench.rng.random() < 0.3
                bench.list_req[bank] = (1, int(null), index, bench.rng.getrandbits(bench.page_w))

    for _ in range(4 * bench.pages_per_bank + 16):
        await bench.step(policy)
        if not any(todo.values()) and all(request is None for request in bench.list_req):
            break
    else:
        raise CheckError("fill did not finish")
    await bench.idle(4)


def random_policy(used, walk_rate=0.4, scheduled_rate=0.3, list_rate=0.2, reclaim_rate=0.3, chain_rate=0.5):
    def policy(bench):
        rng = bench.rng
        awake = [bank for bank in range(bench.banks) if bench.bank_on[bank]]

        def known_page():
            bank = rng.choice(awake)
            return bench.page(bank, rng.choice(used[bank]))

        for port in range(bench.ports):
            if bench.walk[port] is None:
                if rng.random() < walk_rate:
                    bench.walk[port] = (known_page(), int(rng.random() < scheduled_rate))
            elif rng.random() < 0.05:
                bench.walk[port] = None
        for bank in awake:
            if bench.list_req[bank] is None and rng.random() < list_rate:
                write = rng.random() < 0.6
                null = write and rng.random() < 0.3
                bench.list_req[bank] = (int(write), int(null), rng.choice(used[bank]), rng.getrandbits(bench.page_w))
        if bench.reclaim is None and rng.random() < reclaim_rate:
            bench.reclaim = known_page()
        if rng.random() < chain_rate:
            ready = [bank for bank in awake if (bench.chain_ready >> bank) & 1]
            if ready:
                bank = rng.choice(ready)
                page = bench.page(bank, rng.choice(used[bank]))
                bench.chain = (page, rng.getrandbits(bench.page_w), rng.getrandbits(bench.tag_w))

    return policy


@cocotb.test()
async def random_traffic(dut):
    """Random mix of every requester over a few entries per bank."""
    bench = LinkBench(dut, cocotb.RANDOM_SEED)
    await bench.start()
    used = used_indices(bench, 6)
    await fill(bench, used)
    for share in (8, 2):
        bench.share = share
        dut._log.info("random traffic with reclaim share %d", share)
        await bench.run(RANDOM_CYCLES // 2, random_policy(used))
        await bench.idle(20)
        bench.check_quiet()
    dut._log.info("accesses by kind: %s", dict(bench.kinds))
    if bench.kinds[CHAIN_WRITE] == 0 or bench.kinds[WALK_READ] == 0 or bench.kinds[RECLAIM_READ] == 0:
        raise CheckError(f"random traffic missed an access kind: {dict(bench.kinds)}")


@cocotb.test()
async def heavy_collisions(dut):
    """Saturating load on two entries per bank, mostly scheduled."""
    bench = LinkBench(dut, cocotb.RANDOM_SEED + 1)
    await bench.start()
    used = used_indices(bench, 2)
    await fill(bench, used)
    await bench.run(RANDOM_CYCLES // 2, random_policy(used, walk_rate=0.9, scheduled_rate=0.6, chain_rate=0.9))
    await bench.idle(40)
    bench.check_quiet()
    dut._log.info("accesses by kind: %s", dict(bench.kinds))


@cocotb.test()
async def pending_write_order(dut):
    """Reads of an entry with a queued chain write wait for it and return the new value."""
    bench = LinkBench(dut, cocotb.RANDOM_SEED + 2)
    await bench.start()
    used = {bank: [0, 1, 2, 3] for bank in range(bench.banks)}
    await fill(bench, used)
    blocker = bench.page(0, 0)
    target = bench.page(0, 1)
    value = 0x5 & ((1 << bench.page_w) - 1)
    blocking = {"cycles": 12}

    # Hold bank 0 with scheduled reads so that the chain write must queue
    def policy(bench):
        if blocking["cycles"] > 0:
            blocking["cycles"] -= 1
            for port in range(bench.ports - 1):
                if bench.walk[port] is None:
                    bench.walk[port] = (blocker, 1)
        last = bench.ports - 1
        if bench.walk[last] is None and bench.previous is not None and bench.previous.cycle == start:
            bench.walk[last] = (target, 1)
        if bench.list_req[0] is None and bench.previous is not None and bench.previous.cycle == start:
            bench.list_req[0] = (0, 0, 1, 0)
        if bench.reclaim is None and bench.previous is not None and bench.previous.cycle == start:
            bench.reclaim = target

    start = bench.cycle
    bench.chain = (target, value, 1)
    await bench.step(None)
    for _ in range(60):
        await bench.step(policy)
    await bench.idle(10)
    bench.check_quiet()
    if bench.performed[0] < 1:
        raise CheckError("chain write never performed")
    last = bench.ports - 1
    granted = [cycle for cycle, bank, grant in bench.grant_log if cycle > start and grant == ("walk", last)]
    written = [cycle for cycle, bank, index in bench.chain_log if cycle >= start and (bank, index) == bench.split(target)]
    dut._log.info("chain write performed at cycle %s, scheduled read of its entry granted at %s", written[:1], granted[:1])
    if not granted or not written or granted[0] <= written[0]:
        raise CheckError(f"scheduled read passed the queued write (granted at {granted[:1]}, written at {written[:1]})")


async def grant_cycle(bench, grant, after, limit=80):
    """Step until the grant appears in the log after the given cycle, and return its cycle."""
    for _ in range(limit):
        found = [cycle for cycle, _, logged in bench.grant_log if cycle > after and logged == grant]
        if found:
            return found[0]
        await bench.step()
    raise CheckError(f"{grant} never granted after cycle {after}")


@cocotb.test()
async def read_meets_slotted_write(dut):
    """A read waits for a write of its entry that sits in another slot, and a chain write for an older list write."""
    bench = LinkBench(dut, cocotb.RANDOM_SEED + 13)
    await bench.start()
    used = {bank: [0, 1, 2, 3] for bank in range(bench.banks)}
    await fill(bench, used)
    blocker = bench.page(0, 0)
    value = 0x6 & ((1 << bench.page_w) - 1)
    hold = {"cycles": 10}

    # Hold bank 0 with scheduled reads, so that a list push of entry 2 stays in the list slot
    def policy(bench):
        if hold["cycles"] > 0:
            hold["cycles"] -= 1
            for port in range(bench.ports - 1):
                if bench.walk[port] is None:
                    bench.walk[port] = (blocker, 1)

    start = bench.cycle
    bench.list_req[0] = (1, 0, 2, value)
    await bench.step(policy)
    last = bench.ports - 1
    bench.walk[last] = (bench.page(0, 2), 1)
    bench.reclaim = bench.page(0, 2)
    await bench.step(policy)
    push = await grant_cycle(bench, ("list", 0), start)
    read = await grant_cycle(bench, ("walk", last), start)
    reclaim = await grant_cycle(bench, ("reclaim", 0), start)
    dut._log.info("list push granted at cycle %d, walker read at %d, reclaim read at %d", push, read, reclaim)
    if read < push or reclaim < push:
        raise CheckError(f"read of entry 2 granted before the slotted push (push {push}, reads {read} {reclaim})")

    # A null write of entry 3 waits in the slot, and a chain write of entry 3 taken after it lands last
    hold["cycles"] = 10
    start = bench.cycle
    bench.list_req[0] = (1, 1, 3, 0)
    await bench.step(policy)
    chain_value = 0x9 & ((1 << bench.page_w) - 1)
    while not bench.chain_ready & 1:
        await bench.step(policy)
    bench.chain = (bench.page(0, 3), chain_value, 0)
    await bench.step(policy)
    await bench.run(40, policy)
    await bench.idle(10)
    bench.check_quiet()
    stored = int(bench.sram(0).mem[3].value) & ((1 << bench.page_w) - 1)
    dut._log.info("entry 3 holds %#x after the null write and the chain write", stored)
    if stored != chain_value:
        raise CheckError(f"entry 3 holds {stored:#x}, the chain write of {chain_value:#x} landed before the older null write")


@cocotb.test()
async def slots_full_rate(dut):
    """Each slot passes one request per cycle to an otherwise idle bank."""
    bench = LinkBench(dut, cocotb.RANDOM_SEED + 14)
    await bench.start()
    used = {bank: list(range(min(8, bench.pages_per_bank))) for bank in range(bench.banks)}
    await fill(bench, used)
    cycles = 60

    def list_every_cycle(bench):
        if bench.list_req[1] is None:
            bench.list_req[1] = (1, 0, bench.rng.choice(used[1]), bench.rng.getrandbits(bench.page_w))

    def chain_every_cycle(bench):
        if bench.chain_ready >> 2 & 1:
            bench.chain = (bench.page(2, bench.rng.choice(used[2])), bench.rng.getrandbits(bench.page_w), 0)

    def reclaim_every_cycle(bench):
        if bench.reclaim is None:
            bench.reclaim = bench.page(3, bench.rng.choice(used[3]))

    for label, policy, kind in (("list", list_every_cycle, 3), ("chain", chain_every_cycle, CHAIN_WRITE),
                                ("reclaim", reclaim_every_cycle, RECLAIM_READ)):
        before = bench.kinds[kind]
        await bench.run(cycles, policy)
        await bench.idle(12)
        served = bench.kinds[kind] - before
        dut._log.info("%s requests every cycle: %d served in %d cycles", label, served, cycles)
        if served < cycles - 2:
            raise CheckError(f"{label} slot served {served} requests in {cycles} cycles")
    bench.check_quiet()


@cocotb.test()
async def priority_order(dut):
    """All requesters on one bank at once are served in priority order."""
    bench = LinkBench(dut, cocotb.RANDOM_SEED + 3)
    await bench.start()
    used = {bank: list(range(min(8, bench.pages_per_bank))) for bank in range(bench.banks)}
    await fill(bench, used)
    bench.share = 255
    order = []

    # Log what bank 0 does, in order
    original = bench.check_arbitration

    def logged(record):
        before = dict(bench.kinds)
        original(record)
        for kind, count in bench.kinds.items():
            if count != before.get(kind, 0):
                order.append(kind)

    bench.check_arbitration = logged
    bench.walk[0] = (bench.page(0, 1), 1)
    bench.walk[1 % bench.ports] = (bench.page(0, 2), 0) if bench.ports > 1 else bench.walk[0]
    bench.chain = (bench.page(0, 3), 7, 0)
    bench.list_req[0] = (0, 0, 4, 0)
    bench.reclaim = bench.page(0, 5)
    await bench.run(8)
    await bench.idle(6)
    bench.check_quiet()
    expected = [WALK_READ, CHAIN_WRITE, WALK_READ, LIST_POP, RECLAIM_READ]
    dut._log.info("bank 0 served %s", order)
    if order != expected:
        raise CheckError(f"bank 0 served {order}, expected {expected}")


@cocotb.test()
async def reclaim_share(dut):
    """Reclaim gets a slot within its share while walkers saturate the bank."""
    bench = LinkBench(dut, cocotb.RANDOM_SEED + 4)
    await bench.start()
    used = {bank: [0, 1, 2, 3] for bank in range(bench.banks)}
    await fill(bench, used)
    for share, scheduled in ((1, 0), (3, 0), (8, 1), (16, 0)):
        bench.share = share
        bench.reclaim_waits = []

        def policy(bench):
            for port in range(bench.ports):
                if bench.walk[port] is None:
                    bench.walk[port] = (bench.page(0, bench.rng.choice([0, 1, 2])), scheduled)
            if bench.list_req[0] is None:
                bench.list_req[0] = (0, 0, 2, 0)
            if bench.reclaim is None:
                bench.reclaim = bench.page(0, 3)

        await bench.run(200, policy)
        await bench.idle(16)
        bench.check_quiet()
        worst = max(bench.reclaim_waits)
        dut._log.info("share %d (scheduled walkers %d): %d reclaim grants, longest wait %d cycles", share, scheduled, len(bench.reclaim_waits), worst)
        if worst > max(share, 1) - 1:
            raise CheckError(f"reclaim waited {worst} cycles with share {share}")


@cocotb.test()
async def reclaim_share_one_sleep(dut):
    """With a share of 1, a reclaim read of a bank that was in light sleep is taken in its first cycle, and granted
    in the next once the wake time has passed, which the slot cycle covers at a wake time of 1."""
    bench = LinkBench(dut, cocotb.RANDOM_SEED + 12)
    await bench.start()
    used = {bank: [0, 1] for bank in range(bench.banks)}
    await fill(bench, used)

    # Share 1, light sleep after one idle cycle, reclaim busy throughout
    bench.share = 1
    bench.sleep_idle = 1
    bench.reclaim_busy = True
    await bench.idle(3)
    asleep = bench.bits("o_light_sleep", bench.banks)
    dut._log.info("idle banks with reclaim busy: light sleep %s", asleep)
    if not all(asleep):
        raise CheckError(f"busy reclaim with no read kept banks awake: light sleep {asleep}")

    # Reclaim reads a chain that moves between two banks, one read every other cycle
    first, second = 1, bench.banks - 1
    pages = [bench.page(first, 1), bench.page(second, 0), bench.page(first, 0), bench.page(second, 1)]
    others = [bank for bank in range(bench.banks) if bank not in (first, second)]
    expected_waits = []
    for page in pages:
        bench.reclaim = page
        await bench.step()
        record = bench.previous
        if not record.reclaim_ready:
            raise CheckError(f"reclaim read of page {page:#x} not taken in its first cycle")
        bank = bench.split(page)[0]
        wait = bench.wake - 1 if record.asleep[bank] else 0
        expected_waits.append(wait)
        for _ in range(wait):
            await bench.step()
            if bench.previous.grants.get(bank) is not None:
                raise CheckError(f"bank {bank} granted {bench.previous.grants[bank]} within its wake time")
        await bench.step()
        record = bench.previous
        if record.grants.get(bank) != ("reclaim", 0):
            raise CheckError(f"reclaim read of page {page:#x} not granted {wait + 1} cycles after it was taken")
        awake = [other for other in others if not record.asleep[other]]
        if awake:
            raise CheckError(f"banks {awake} left light sleep for reclaim reads of banks {first} and {second}")
    dut._log.info("reclaim reads taken in their first cycle and granted after a wake time of %d cycles, waits %s",
                  bench.wake, bench.reclaim_waits)
    if bench.reclaim_waits != expected_waits:
        raise CheckError(f"reclaim slot head waited {bench.reclaim_waits} with a share of 1, expected {expected_waits}")

    # Reclaim still busy but not reading lets both banks sleep
    await bench.idle(8)
    if not all(bench.bits("o_light_sleep", bench.banks)):
        raise CheckError("a bank stayed awake after the last reclaim read")
    bench.sleep_idle = 0
    bench.share = 8
    await bench.idle(4)
    bench.check_quiet()


@cocotb.test()
async def ecc_errors(dut):
    """Single-bit errors are corrected and counted, double-bit errors flagged."""
    bench = LinkBench(dut, cocotb.RANDOM_SEED + 5)
    await bench.start()
    used = {bank: [0, 1] for bank in range(bench.banks)}
    await fill(bench, used)
    link_w = bench.page_w + bench.check_w
    seen = []

    original = bench.sample

    def sample():
        if bench.get("o_error_valid"):
            seen.append(bench.get("o_error_capture") & 0xFFFF)
        original()

    bench.sample = sample
    readers = ["walk", "list", "reclaim"]
    patterns = [1 << bit for bit in range(link_w)]
    patterns += [(1 << first) | (1 << (first + 1 + bench.rng.randrange(link_w - first - 1))) for first in range(link_w - 1)]
    for number, pattern in enumerate(patterns):
        bank = number % bench.banks
        index = number % 2
        value = bench.rng.getrandbits(bench.page_w)
        reader = readers[number % 3]

        # Store a corrupted codeword, then read it back
        def policy(bench):
            bench.poke(bank, index, bench.codeword(value) ^ pattern)
            if reader == "walk":
                bench.walk[number % bench.ports] = (bench.page(bank, index), number % 2)
            elif reader == "list":
                bench.list_req[bank] = (0, 0, index, 0)
            else:
                bench.reclaim = bench.page(bank, index)

        await bench.step(policy)
        await bench.run(5)
    await bench.idle(10)
    bench.check_quiet()
    dut._log.info("%d corrected, %d uncorrectable", bench.corrected, bench.uncorrectable)
    if bench.corrected != link_w or bench.uncorrectable != link_w - 1:
        raise CheckError(f"model counted {bench.corrected}/{bench.uncorrectable} errors for {len(patterns)} patterns")
    if seen != bench.error_pages:
        raise CheckError(f"error pages {seen}, expected {bench.error_pages}")
    if bench.captured != bench.captures:
        raise CheckError(f"captures {bench.captured[:4]}..., expected {bench.captures[:4]}...")
    kinds = sorted(set(kind for _, kind, _ in bench.captured))
    dut._log.info("captured access kinds %s, uncorrectable in %d", kinds, sum(bad for *_, bad in bench.captured))
    if kinds != sorted([WALK_READ, LIST_POP, RECLAIM_READ]):
        raise CheckError(f"captured kinds {kinds}")


@cocotb.test()
async def bank_off(dut):
    """A shut-down bank is never accessed and takes no chain writes."""
    bench = LinkBench(dut, cocotb.RANDOM_SEED + 6)
    await bench.start()
    used = used_indices(bench, 4)
    await fill(bench, used)
    off = 1
    bench.bank_on[off] = False
    await bench.idle(2)
    for bank in range(bench.banks):
        bench.code = {key: value for key, value in bench.code.items() if key[0] != off}

    # Requests to the off bank wait, the others flow
    def policy(bench):
        random_policy(used)(bench)
        if bench.walk[0] is None:
            bench.walk[0] = (bench.page(off, used[off][0]), 1)

    await bench.run(300, policy)
    if (bench.chain_ready >> off) & 1:
        raise CheckError("chain ready for a shut-down bank")
    waiting = bench.walk_slot[0]
    if waiting is None or bench.split(waiting[0])[0] != off:
        raise CheckError(f"walker slot 0 holds {waiting}, expected its read of the shut-down bank")
    await bench.idle(20)
    if bench.walk_slot[0] != waiting:
        raise CheckError("walker read of a shut-down bank left its slot")

    # Wake the bank, which serves the waiting read, then write it again and use it
    bench.bank_on[off] = True
    await bench.idle(4)
    bench.check_quiet()
    await fill(bench, {off: used[off]})
    await bench.run(300, random_policy(used))
    await bench.idle(20)
    bench.check_quiet()


async def fill_bump(bench, bounds):
    """Take entries out of the bump region in order with null writes, then store values in half of them."""
    todo = {bank: list(range(bound)) for bank, bound in bounds.items()}
    values = {bank: [index for index in range(bound) if bench.rng.random() < 0.5] for bank, bound in bounds.items()}

    def policy(bench):
        for bank in todo:
            if bench.list_req[bank] is not None:
                continue
            if todo[bank]:
                bench.list_req[bank] = (1, 1, todo[bank].pop(0), 0)
            elif values[bank]:
                bench.list_req[bank] = (1, 0, values[bank].pop(), bench.rng.getrandbits(bench.page_w))

    for _ in range(8 * bench.pages_per_bank + 16):
        await bench.step(policy)
        if not any(todo.values()) and not any(values.values()) and all(request is None for request in bench.list_req):
            break
    else:
        raise CheckError("bump fill did not finish")
    await bench.idle(4)
    for bank, bound in bounds.items():
        if bench.bound[bank] != bound:
            raise CheckError(f"bank {bank}: written bound {bench.bound[bank]}, expected {bound}")


def corrupt(bench, bank, index, bits):
    """Flip bits of a stored entry, through the model so that reads expect the error."""
    link_w = bench.page_w + bench.check_w
    positions = bench.rng.sample(range(link_w), bits)
    pattern = sum(1 << position for position in positions)
    bench.poke(bank, index, bench.code[(bank, index)] ^ pattern)


def garbage_above(bench, bounds, count=6):
    """Fill entries above each bound with uncorrectable words the model does not know of."""
    link_w = bench.page_w + bench.check_w
    for bank, bound in bounds.items():
        for index in range(bound, min(bound + count, bench.pages_per_bank)):
            word = bench.codeword(bench.rng.getrandbits(bench.page_w)) ^ 0b11
            bench.sram(bank).mem[index].value = word & ((1 << link_w) - 1)


@cocotb.test()
async def scrub_pass(dut):
    """A pass reads every written entry of the awake banks once, corrects single errors and writes them back."""
    bench = LinkBench(dut, cocotb.RANDOM_SEED + 7)
    await bench.start()
    size = min(bench.pages_per_bank, 24)
    bounds = {bank: bench.rng.choice([0, 1, size // 2, size]) for bank in range(bench.banks)}
    bounds[0] = size
    bounds[bench.banks - 1] = 0
    await fill_bump(bench, bounds)
    singles, doubles = [], []

    def plant(bench):
        garbage_above(bench, bounds)
        for bank, bound in bounds.items():
            for index in range(bound):
                draw = bench.rng.random()
                if draw < 0.25:
                    corrupt(bench, bank, index, 1)
                    singles.append((bank, index))
                elif draw < 0.35:
                    corrupt(bench, bank, index, 2)
                    doubles.append((bank, index))

    await bench.step(plant)
    dut._log.info("bounds %s, %d single and %d double errors planted", bounds, len(singles), len(doubles))

    interval = 3
    bench.scrub_interval = interval
    entries = sum(bounds.values())
    for _ in range((entries + bench.banks + 4) * interval * 4):
        await bench.step()
        if len(bench.scrub_passes) >= 3:
            break
    else:
        raise CheckError(f"scrubber finished {len(bench.scrub_passes)} passes")
    bench.scrub_interval = 0
    await bench.idle(10)

    # Each pass reads every entry below the bound once, in order
    expected = [(bank, index) for bank in range(bench.banks) for index in range(bounds[bank])]
    start = 0
    for number, end in enumerate(bench.scrub_passes):
        reads = [(bank, index) for cycle, bank, index in bench.scrub_reads if start <= cycle < end]
        dut._log.info("pass %d ended at cycle %d with %d reads", number + 1, end, len(reads))
        if reads != expected:
            raise CheckError(f"pass {number + 1} read {reads[:6]}..., expected {expected[:6]}...")
        start = end

    # Reads of one bank follow each other at exactly the interval
    for before, after in zip(bench.scrub_reads, bench.scrub_reads[1:]):
        if before[1] == after[1] and after[2] == before[2] + 1 and after[0] - before[0] != interval:
            raise CheckError(f"scrubber reads at cycles {before[0]} and {after[0]}, interval {interval}")

    # Single errors are written back once, double errors stay and are reported in every pass
    if bench.scrub_writes != len(singles):
        raise CheckError(f"{bench.scrub_writes} write-backs for {len(singles)} single errors")
    for bank, index in singles:
        held = int(bench.sram(bank).mem[index].value)
        clean = bench.codeword(bench.model_read(bank, index)[0])
        if held != clean:
            raise CheckError(f"entry {bank}:{index} holds {held:#x} after the scrub, expected {clean:#x}")
    passes = len(bench.scrub_passes)
    if bench.corrected != len(singles) or bench.uncorrectable < (passes - 1) * len(doubles):
        raise CheckError(f"counted {bench.corrected}/{bench.uncorrectable} errors in {passes} passes")
    if bench.captured != bench.captures or any(kind != SCRUB_READ for _, kind, _ in bench.captured):
        raise CheckError(f"captures {bench.captured[:4]}..., expected {bench.captures[:4]}...")
    bench.check_quiet()
    dut._log.info("%d write-backs, %d uncorrectable scrubber reads, accesses by kind %s", bench.scrub_writes,
                  bench.scrub_uncorrectable_seen, dict(bench.kinds))


@cocotb.test()
async def scrub_race(dut):
    """A write after the scrubber read of an entry wins over the write-back."""
    bench = LinkBench(dut, cocotb.RANDOM_SEED + 8)
    await bench.start()
    bounds = {bank: 0 for bank in range(bench.banks)}
    bounds[0] = 4
    await fill_bump(bench, bounds)
    raced = {"same cycle": 0, "while waiting": 0}
    bench.scrub_interval = 12
    value = 0x3 & ((1 << bench.page_w) - 1)

    for round_number in range(6):
        await bench.step(lambda bench: (corrupt(bench, 0, 1, 1), corrupt(bench, 0, 2, 1)))
        state = {"stage": None, "cycles": 0}

        # Write entry 1 in the cycle after its scrubber read, and entry 2 while its write-back waits
        def policy(bench):
            record = bench.previous
            scrubbed = (
                record is not None
                and record.access[0] is not None
                and not record.access[0][0]
                and 0 not in record.grants
            )
            if scrubbed and record.access[0][1] == 1 and state["stage"] is None:
                bench.list_req[0] = (1, 0, 1, value + round_number)
                raced["same cycle"] += 1
                state["stage"] = "first"
            elif scrubbed and record.access[0][1] == 2 and state["stage"] == "first":
                state["stage"] = "second"
                state["cycles"] = 0
            if state["stage"] == "second":
                state["cycles"] += 1
                if state["cycles"] <= 4:
                    for port in range(bench.ports):
                        if bench.walk[port] is None:
                            bench.walk[port] = (bench.page(0, 3), 1)
                if state["cycles"] == 2:
                    bench.chain = (bench.page(0, 2), value + round_number + 1, 0)
                    raced["while waiting"] += 1
                if state["cycles"] > 4:
                    state["stage"] = "done"

        for _ in range(200):
            await bench.step(policy)
            if state["stage"] == "done":
                break
        else:
            raise CheckError(f"round {round_number}: the scrubber never reached entries 1 and 2")
        await bench.idle(8)
        for index in (1, 2):
            if bench.model_read(0, index)[1]:
                raise CheckError(f"round {round_number}: entry {index} still holds the planted error in the model")
    bench.scrub_interval = 0
    await bench.idle(20)
    bench.check_quiet()
    dut._log.info("races %s, %d write-backs", raced, bench.scrub_writes)
    if min(raced.values()) == 0:
        raise CheckError(f"a race was never set up: {raced}")


async def write_once(bench, kind, bank, index, value):
    """Issue one chain write or one free-list write and wait until the model has taken it."""

    def policy(bench):
        if kind == "chain":
            if bench.chain is None and (bench.chain_ready >> bank) & 1 and not issued:
                bench.chain = (bench.page(bank, index), value, 0)
                issued.append(1)
        elif bench.list_req[bank] is None and not issued:
            bench.list_req[bank] = (1, int(kind == "null"), index, value)
            issued.append(1)

    issued = []
    for _ in range(40):
        await bench.step(policy)
        if issued and bench.chain is None and bench.list_req[bank] is None:
            break
    await bench.idle(6)


@cocotb.test()
async def injection(dut):
    """LINK_INJECT corrupts exactly one write, of the named page, the next chain write or the next push."""
    bench = LinkBench(dut, cocotb.RANDOM_SEED + 9)
    await bench.start()
    size = min(bench.pages_per_bank, 8)
    bounds = {bank: size - 2 for bank in range(bench.banks)}
    await fill_bump(bench, bounds)
    cases = []
    for double in (0, 1):
        for mode in ("page chain", "page push", "page null", "next chain", "next push"):
            cases.append((mode, double))
    bench.rng.shuffle(cases)
    flags = {"next chain": INJECT_NEXT_CHAIN, "next push": INJECT_NEXT_PUSH}
    for mode, double in cases:
        bank = bench.rng.randrange(bench.banks)
        index = bench.rng.randrange(size - 2)
        if mode == "page null":
            index = bench.bound[bank]
            if index >= bench.pages_per_bank:
                continue
        other = (index + 1) % (size - 2)
        target = bench.page(bank, index)
        bench.inject = INJECT_ARM | (INJECT_DOUBLE if double else 0) | flags.get(mode, 0) | target
        logged = len(bench.injected)
        done = bench.inject_done_seen

        # A write that must not match, then the one that must, then the same again
        if mode == "page chain":
            await write_once(bench, "chain", bank, other, 5)
            await write_once(bench, "chain", bank, index, 6)
            await write_once(bench, "chain", bank, index, 7)
        elif mode == "page push":
            await write_once(bench, "push", bank, other, 5)
            await write_once(bench, "push", bank, index, 6)
            await write_once(bench, "push", bank, index, 7)
        elif mode == "page null":
            await write_once(bench, "push", bank, other, 5)
            await write_once(bench, "null", bank, index, 0)
            await write_once(bench, "push", bank, index, 7)
        elif mode == "next chain":
            await write_once(bench, "push", bank, other, 5)
            await write_once(bench, "chain", bank, index, 6)
            await write_once(bench, "chain", bank, index, 7)
        else:
            await write_once(bench, "chain", bank, other, 5)
            await write_once(bench, "push", bank, index, 6)
            await write_once(bench, "push", bank, index, 7)
        new = bench.injected[logged:]
        want_kind = {"page chain": "chain", "next chain": "chain", "page null": "null"}.get(mode, "push")
        want = [(want_kind, bank, index, 3 if double else 1)]
        if new != want:
            raise CheckError(f"{mode}, double {double}: corrupted {new}, expected {want}")
        if bench.inject & INJECT_ARM or bench.inject_done_seen != done + 1:
            raise CheckError(f"{mode}, double {double}: ARM not cleared once ({bench.inject_done_seen - done} done pulses)")

        # The third write replaced the corrupted word, so plant the same flip again and read it back
        flip = 3 if double else 1
        before = (bench.corrected, bench.uncorrectable)

        def read_back(bench):
            bench.poke(bank, index, bench.code[(bank, index)] ^ flip)
            bench.walk[0] = (target, 0)

        await bench.step(read_back)
        await bench.idle(6)
        counted = (bench.corrected - before[0], bench.uncorrectable - before[1])
        if counted != ((0, 1) if double else (1, 0)):
            raise CheckError(f"{mode}, double {double}: read back counted {counted}")
        await bench.step(lambda bench: bench.poke(bank, index, bench.code[(bank, index)] ^ flip))
        dut._log.info("%s, double %d: corrupted %s and cleared ARM", mode, double, new[0][:3])

    # Back-to-back matching writes, and pushes to every bank in one cycle: only the first is corrupted
    for flag, label in ((INJECT_NEXT_CHAIN, "chain"), (INJECT_NEXT_PUSH, "push")):
        logged = len(bench.injected)
        bench.inject = INJECT_ARM | flag
        writes = [(bank, index) for bank in range(bench.banks) for index in (0, 1)]

        def policy(bench):
            if label == "chain":
                ready = [entry for entry in writes if (bench.chain_ready >> entry[0]) & 1]
                if ready and bench.chain is None:
                    writes.remove(ready[0])
                    bench.chain = (bench.page(*ready[0]), 9, 0)
            else:
                for bank in range(bench.banks):
                    if bench.list_req[bank] is None and (bank, 0) in writes:
                        writes.remove((bank, 0))
                        bench.list_req[bank] = (1, 0, 0, 9)

        for _ in range(40):
            await bench.step(policy)
        await bench.idle(8)
        new = bench.injected[logged:]
        dut._log.info("back-to-back %s writes: corrupted %s", label, new)
        if len(new) != 1 or new[0][0] != label or bench.inject & INJECT_ARM:
            raise CheckError(f"back-to-back {label} writes corrupted {new}, ARM {bench.inject >> 31}")
        bench.inject = 0
        await bench.step(lambda bench: bench.poke(new[0][1], new[0][2], bench.code[new[0][1:3]] ^ new[0][3]))
    bench.check_quiet()


@cocotb.test()
async def random_scrub_inject_sleep(dut):
    """Random traffic with the scrubber, random injections, planted errors and light sleep."""
    bench = LinkBench(dut, cocotb.RANDOM_SEED + 10)
    await bench.start()
    size = min(bench.pages_per_bank, 6)
    bounds = {bank: size for bank in range(bench.banks)}
    await fill_bump(bench, bounds)
    used = {bank: list(range(size)) for bank in range(bench.banks)}
    modes = [0, INJECT_NEXT_CHAIN, INJECT_NEXT_PUSH, INJECT_NEXT_CHAIN | INJECT_NEXT_PUSH]

    def extras(bench):
        rng = bench.rng
        # Software arms again only after the register file has shown ARM low for a cycle
        if not bench.inject & INJECT_ARM and bench.arm_low > 0 and rng.random() < 0.02:
            bank = rng.randrange(bench.banks)
            page = bench.page(bank, rng.randrange(size))
            bench.inject = INJECT_ARM | (INJECT_DOUBLE if rng.random() < 0.5 else 0) | rng.choice(modes) | page
        if rng.random() < 0.03:
            bank = rng.randrange(bench.banks)
            index = rng.randrange(size)
            # Leave alone an entry with a write waiting or one just written, which the model may not show yet
            slotted = any(entry[2] == index for entry in bench.list_slot[bank])
            last = bench.previous.access[bank] if bench.previous is not None else None
            written = last is not None and last[0] and last[1] == index
            if bench.bank_on[bank] and not slotted and not written and not any(entry[0] == index for entry in bench.pending[bank]):
                corrupt(bench, bank, index, 1 if rng.random() < 0.8 else 2)

    phases = [
        ("busy, scrub every cycle", 1, 0, random_policy(used)),
        ("busy, scrub every 3 cycles", 3, 0, random_policy(used, walk_rate=0.8, chain_rate=0.8)),
        ("light load with light sleep", 2, 4, random_policy(used, walk_rate=0.02, list_rate=0.02, reclaim_rate=0.02, chain_rate=0.05)),
        ("idle with light sleep and a slow scrub", 40, 3, None),
    ]
    for label, interval, sleep_idle, traffic in phases:
        bench.scrub_interval = interval
        bench.sleep_idle = sleep_idle
        reads = len(bench.scrub_reads)

        def policy(bench):
            if traffic is not None:
                traffic(bench)
            extras(bench)

        await bench.run(RANDOM_CYCLES // 2, policy)
        bench.inject &= ~INJECT_ARM
        await bench.idle(30)
        bench.check_quiet()
        dut._log.info("%s: %d scrubber reads, %d write-backs, %d injections, sleep cycles %s", label,
                      len(bench.scrub_reads) - reads, bench.scrub_writes, len(bench.injected), bench.sleep_cycles)
    if bench.scrub_writes == 0 or not bench.injected or sum(bench.sleep_cycles) == 0:
        raise CheckError("random run missed the write-back, the injection or light sleep")


@cocotb.test()
async def light_sleep(dut):
    """Idle banks enter light sleep after the set idle time, also when they hold free-list entries, and wake in one cycle."""
    bench = LinkBench(dut, cocotb.RANDOM_SEED + 11)
    await bench.start()
    used = {bank: list(range(min(4, bench.pages_per_bank))) for bank in range(bench.banks)}
    await fill(bench, used)
    idle = 6
    bench.sleep_idle = idle
    await bench.idle(idle + 2)
    asleep = bench.bits("o_light_sleep", bench.banks)
    if not all(asleep):
        raise CheckError(f"banks asleep {asleep} after {idle + 2} idle cycles")

    # A walker read of a sleeping bank is taken into its slot at once, which wakes the macro on its way in,
    # and granted once the macro has been out of light sleep for the wake time, in the next cycle at a wake
    # time of 1 as on an awake bank
    bench.walk[0] = (bench.page(0, 1), 1)
    await bench.step()
    if not bench.previous.walk_ready & 1 or not bench.previous.asleep[0]:
        raise CheckError("read not taken into its slot, or the bank was awake")
    for cycle in range(bench.wake - 1):
        await bench.step()
        if bench.previous.asleep[0] or bench.previous.grants.get(0) is not None:
            raise CheckError(f"bank asleep or granted in cycle {cycle + 1} of its wake time")
    await bench.step()
    if bench.previous.grants.get(0) != ("walk", 0):
        raise CheckError(f"bank did not grant a slotted read {bench.wake - 1} cycles after leaving light sleep")
    await bench.idle(idle + 4)

    # No sleep with the idle time set to zero
    bench.sleep_idle = 0
    await bench.idle(40)
    if any(bench.bits("o_light_sleep", bench.banks)):
        raise CheckError("bank in light sleep with the idle time at zero")
    bench.check_quiet()
    dut._log.info("sleep cycles per bank %s", bench.sleep_cycles)


@cocotb.test()
async def scrub_drain_shutdown(dut):
    """Banks drain and shut down by the power manager's rule while the scrubber reads them, then wake with a
    bound set. The scrubber reads no waking or draining bank, and no bank is busy in its first cycle off."""
    bench = LinkBench(dut, cocotb.RANDOM_SEED + 12)
    await bench.start()
    bench.power_rule = True
    size = min(bench.pages_per_bank, 12)
    await fill_bump(bench, {bank: size for bank in range(bench.banks)})
    scrub = dut.u_scrub
    counts = {"shutdowns": 0, "raised at drain": 0, "granted at drain": 0, "waking cycles": 0}
    target = None

    # Walker reads of the open banks other than the one under test, so that scrubber reads wait at times
    def traffic(bench):
        rng = bench.rng
        banks = [bank for bank in range(bench.banks)
                 if bank != target and bench.bank_on[bank] and bench.bank_awake[bank] and not bench.bank_draining[bank]]
        for port in range(bench.ports):
            if bench.walk[port] is None and rng.random() < 0.3:
                bench.walk[port] = (bench.page(rng.choice(banks), rng.randrange(size)), int(rng.random() < 0.3))

    # Shut a draining bank down in the cycle after it showed idle, as the power manager does
    def power(bench):
        traffic(bench)
        if bench.bank_draining[target] and not bench.busy_seen[target]:
            bench.bank_on[target] = False
            bench.bank_awake[target] = False
            bench.bank_draining[target] = False

    for round_number in range(3 * (bench.banks - 1)):
        target = 1 + round_number % (bench.banks - 1)
        bench.scrub_interval = 1 + round_number % 3
        for _ in range(40 * size * bench.banks):
            await bench.step(traffic)
            if int(scrub.request_r.value) and int(scrub.bank_r.value) == target:
                break
        else:
            raise CheckError(f"round {round_number}: the scrubber never requested bank {target}")
        await bench.run(bench.rng.randrange(3), traffic)

        # Start the drain, with the scrubber's request raised or just served
        bench.bank_draining[target] = True
        await bench.step(traffic)
        raised = int(scrub.request_r.value) and int(scrub.bank_r.value) == target
        counts["raised at drain"] += raised
        counts["granted at drain"] += raised and bench.previous.access[target] is not None
        for _ in range(200):
            await bench.step(power)
            if not bench.bank_on[target]:
                break
        else:
            raise CheckError(f"round {round_number}: draining bank {target} never went idle")
        counts["shutdowns"] += 1
        bench.code = {key: value for key, value in bench.code.items() if key[0] != target}
        await bench.run(bench.rng.randint(2, 6), traffic)

        # Wake it with entries below a bound the scrubber must not read until the wake completes
        bench.bank_on[target] = True
        waking = bench.rng.randint(4, 20)
        for _ in range(waking):
            bench.bound[target] = size
            await bench.step(traffic)
        counts["waking cycles"] += waking
        bench.bound[target] = 0
        bench.bank_awake[target] = True
        await bench.idle(4)
        await fill_bump(bench, {target: size})

    # Stop the scrubber after its last raised request, which it serves whatever the interval
    bench.scrub_interval = 0xFFFF
    await bench.idle(4)
    bench.scrub_interval = 0
    await bench.idle(20)
    bench.check_quiet()
    dut._log.info("drain and shutdown under the scrubber: %s, %d scrubber reads", counts, len(bench.scrub_reads))
    if counts["raised at drain"] == 0:
        raise CheckError(f"no drain met a raised scrubber request: {counts}")
