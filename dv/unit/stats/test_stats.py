# Statistics unit testbench runner

import sys
from pathlib import Path

import pytest

from sim import build as build_image, run as run_image

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE))
SOURCES = ["dv/unit/stats/waivers.vlt", "rtl/ism_pkg.sv", "rtl/ism_csr_pkg.sv", "rtl/ism_check_enable.sv",
           "rtl/ism_sram_1r1w.sv", "rtl/ism_clock_gate.sv", "rtl/ism_stats_deltas.sv",
           "rtl/ism_stats_counter_ram.sv", "rtl/ism_stats.sv"]
DEFINES = {"large": {}, "small": {"ISM_BUILD_SMALL": 1}}

CASES = [
    ("random_traffic", 501),
    ("clears_racing", 502),
    ("delta_burst", 503),
    ("reset_mid_traffic", 504),
    ("wide_values", 505),
]


def run(variant, testcase, seed, env=None):
    """Run one cocotb test on one build through the shared runner, which fails unless it passed."""
    print(f"stats: running {testcase} on the {variant} build, seed {seed}", flush=True)
    image = build_image("ism_stats", sources=SOURCES, defines=DEFINES[variant], build_dir="build/stats")
    run_image(image, "stats_tests", testcase=testcase, seed=seed, extra_env={"STATS_SEED": seed, **(env or {})})
    print(f"stats: {testcase} passed", flush=True)


@pytest.mark.parametrize("testcase, seed", CASES)
def test_small(testcase, seed):
    run("small", testcase, seed)


@pytest.mark.parametrize("testcase, seed", CASES)
def test_large(testcase, seed):
    run("large", testcase, seed + 100)
