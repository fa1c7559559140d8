# Link light sleep after a scrubber write-back

import cocotb

from link_bench import CheckError, LinkBench
from link_tests import corrupt, fill_bump

IDLE = 6


async def cycles_to_sleep(bench, policy, is_last_write, limit=400):
    """Step until the bank 0 write picked by is_last_write, then count the cycles until bank 0 sleeps."""
    write_cycle = None
    for _ in range(limit):
        await bench.step(policy)
        record = bench.previous
        access = record.access[0]
        if write_cycle is None:
            if access is not None and access[0] and is_last_write(access):
                write_cycle = record.cycle
            continue
        if access is not None:
            raise CheckError(f"cycle {record.cycle}: bank 0 accessed again before it slept")
        if record.asleep[0]:
            return write_cycle, record.cycle - write_cycle
    raise CheckError("bank 0 never wrote the entry or never entered light sleep")


@cocotb.test()
async def sleep_after_write_back(dut):
    """A link bank enters light sleep as many cycles after a scrubber write-back as after a chain write."""
    bench = LinkBench(dut, cocotb.RANDOM_SEED + 41)
    await bench.start()
    bounds = {bank: 0 for bank in range(bench.banks)}
    bounds[0] = 1
    await fill_bump(bench, bounds)
    bench.sleep_idle = IDLE
    await bench.idle(IDLE + 4)

    # Reference: one chain write of entry 0
    issued = []

    def chain_once(bench):
        if not issued and bench.chain is None and bench.chain_ready & 1:
            bench.chain = (bench.page(0, 0), 0x5 & ((1 << bench.page_w) - 1), 0)
            issued.append(1)

    write_cycle, chain_cycles = await cycles_to_sleep(bench, chain_once, lambda access: access[1] == 0)
    dut._log.info("chain write at cycle %d, light sleep %d cycles later", write_cycle, chain_cycles)
    await bench.idle(4)

    # A single-bit error in entry 0, read and written back by the scrubber
    await bench.step(lambda bench: corrupt(bench, 0, 0, 1))
    bench.scrub_interval = 40
    write_cycle, fix_cycles = await cycles_to_sleep(bench, None, lambda access: access[1] == 0)
    bench.scrub_interval = 0
    dut._log.info("scrubber write-back at cycle %d, light sleep %d cycles later", write_cycle, fix_cycles)
    if bench.scrub_writes != 1:
        raise CheckError(f"{bench.scrub_writes} scrubber write-backs, expected 1")

    await bench.idle(60)
    bench.sleep_idle = 0
    await bench.idle(4)
    bench.check_quiet()
    if fix_cycles != chain_cycles:
        raise CheckError(
            f"light sleep {fix_cycles} cycles after a scrubber write-back, {chain_cycles} after a chain write")
