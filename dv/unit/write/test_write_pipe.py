# Write pipeline unit testbench runner

import sys
from pathlib import Path

import pytest

sys.path.insert(0, str(Path(__file__).resolve().parent))

from write_runner import run  # noqa: E402

SOURCES = sorted(path.name for path in (Path(__file__).resolve().parents[3] / "rtl").glob("ism_write_*.sv"))


@pytest.mark.parametrize(
    "variant, testcase, seed",
    [
        ("small", "store_and_forward", 19),
        ("small", "mixed_traffic", 23),
        ("small", "speed_check", 29),
        ("small", "bank_stalls", 31),
        ("small", "page_reuse", 37),
        ("formal", "page_reuse", 41),
    ],
)
def test_write_pipe(variant, testcase, seed):
    run("ism_write_pipe", SOURCES, variant, "write_pipe_tests", testcase, seed, "WRITE_SEED")
