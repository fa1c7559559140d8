# Ingress unit testbench runner

import sys
from pathlib import Path

import pytest

sys.path.insert(0, str(Path(__file__).resolve().parent))

from write_runner import run  # noqa: E402


@pytest.mark.parametrize(
    "testcase, seed",
    [
        ("lengths", 3),
        ("keep_gaps", 5),
        ("over_length", 7),
        ("error_bit", 11),
        ("fifo_full", 13),
        ("random_mix", 17),
    ],
)
def test_ingress(testcase, seed):
    run("ism_ingress", ["ism_ingress.sv"], "large", "ingress_tests", testcase, seed, "INGRESS_SEED")
