# SECDED encoder and decoder tests

import random

import cocotb
from cocotb.triggers import Timer

from secded_model import check_width, decode, encode

SAMPLE_WORDS = 48


def sample_words(data_w, rng):
    """Corner words, walking ones and a random sample."""
    mask = (1 << data_w) - 1
    if data_w <= 8:
        return list(range(1 << data_w))
    words = {0, mask, 0x5555 & mask, 0xAAAA & mask}
    words.update(1 << bit for bit in range(data_w))
    words.update(mask ^ (1 << bit) for bit in range(data_w))
    while len(words) < SAMPLE_WORDS + 2 * data_w + 4:
        words.add(rng.getrandbits(data_w))
    return sorted(words)


async def settle():
    await Timer(1, unit="ns")


@cocotb.test()
async def secded_errors(dut):
    """Encode sample words, then decode them with every single and double bit error."""
    data_w = len(dut.i_data)
    check_w = check_width(data_w)
    assert len(dut.o_check) == check_w, f"check width {len(dut.o_check)}, expected {check_w}"
    total_w = data_w + check_w
    rng = random.Random(cocotb.RANDOM_SEED)
    words = sample_words(data_w, rng)
    dut._log.info("data width %d, check width %d, %d words", data_w, check_w, len(words))

    checked = 0
    for data in words:
        # Compare the encoder with the model
        dut.i_data.value = data
        await settle()
        check = encode(data, data_w)
        assert int(dut.o_check.value) == check, f"data {data:#x}: check {int(dut.o_check.value):#x}, expected {check:#x}"
        code = (check << data_w) | data

        # Decode the clean word and every error pattern of one or two bits
        patterns = [0]
        patterns += [1 << bit for bit in range(total_w)]
        patterns += [(1 << first) | (1 << second) for first in range(total_w) for second in range(first + 1, total_w)]
        for pattern in patterns:
            stored = code ^ pattern
            stored_data = stored & ((1 << data_w) - 1)
            stored_check = stored >> data_w
            dut.i_code_data.value = stored_data
            dut.i_code_check.value = stored_check
            await settle()
            expected = decode(stored_data, stored_check, data_w)
            flips = bin(pattern).count("1")
            got = (int(dut.o_data.value), bool(dut.o_corrected.value), bool(dut.o_uncorrectable.value))
            assert got == expected, f"data {data:#x} pattern {pattern:#x}: got {got}, model {expected}"
            # The model itself must meet the code's promise
            if flips == 0:
                assert expected == (data, False, False)
            elif flips == 1:
                assert expected == (data, True, False), f"model fails single error {pattern:#x}"
            else:
                assert expected[2] and not expected[1], f"model misses double error {pattern:#x}"
            checked += 1
        if len(words) > 64 and words.index(data) % 16 == 0:
            dut._log.info("checked %d patterns so far", checked)
    dut._log.info("checked %d patterns in total", checked)
