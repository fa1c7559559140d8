# Link memory unit tests

import cocotb

from link_bench import CHAIN_WRITE, LIST_POP, RECLAIM_READ, WALK_READ, CheckError, LinkBench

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
    accepted_at = None
    for _ in range(60):
        await bench.step(policy)
        if accepted_at is None and bench.walk[bench.ports - 1] is None and bench.previous.cycle > start + 1:
            accepted_at = bench.previous.cycle
    await bench.idle(10)
    bench.check_quiet()
    if bench.performed[0] < 1:
        raise CheckError("chain write never performed")
    dut._log.info("scheduled read of the pending entry accepted at cycle %s", accepted_at)
    if accepted_at is None or accepted_at < start + 12:
        raise CheckError(f"scheduled read passed the queued write (accepted at {accepted_at}, blocking until {start + 12})")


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
        await bench.idle(8)
        bench.check_quiet()
        worst = max(bench.reclaim_waits)
        dut._log.info("share %d (scheduled walkers %d): %d reclaim grants, longest wait %d cycles", share, scheduled, len(bench.reclaim_waits), worst)
        if worst > max(share, 1) - 1:
            raise CheckError(f"reclaim waited {worst} cycles with share {share}")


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
            seen.append(bench.get("o_error_page"))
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
    if bench.walk[0] is None:
        raise CheckError("walker read of a shut-down bank was accepted")
    await bench.idle(20)
    bench.check_quiet()

    # Wake the bank, write it again and use it
    bench.bank_on[off] = True
    await bench.idle(2)
    await fill(bench, {off: used[off]})
    await bench.run(300, random_policy(used))
    await bench.idle(20)
    bench.check_quiet()
