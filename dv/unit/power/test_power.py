# Power manager unit testbench runner

import sys
from pathlib import Path

import pytest

from sim import build as build_image, run as run_image

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE))
SOURCES = ["dv/unit/power/waivers.vlt", "rtl/ism_pkg.sv", "rtl/ism_check_enable.sv", "rtl/ism_look_back.sv",
           "rtl/ism_power.sv"]
DEFINES = {"large": {}, "small": {"ISM_BUILD_SMALL": 1}}

SMALL_CASES = [
    ("idle_settle", 301),
    ("idle_settle_reset_dwell", 302),
    ("load_ramp", 303),
    ("load_step", 304),
    ("pressure_wake", 305),
    ("drain_waits_for_pages", 306),
    ("drain_start_pop", 310),
    ("drain_return", 307),
    ("wake_request", 308),
    ("settings_limits", 309),
]
LARGE_CASES = [
    ("idle_settle", 401),
    ("load_step", 404),
    ("pressure_wake", 405),
    ("drain_waits_for_pages", 406),
    ("drain_start_pop", 410),
    ("drain_return", 407),
    ("wake_request", 408),
    ("settings_limits", 409),
]
RANDOM_SEEDS = {"small": [311, 312, 313, 314], "large": [411, 412]}


def run(variant, testcase, seed, env=None):
    """Run one cocotb test on one build through the shared runner, which fails unless it passed."""
    print(f"power: running {testcase} on the {variant} build, seed {seed}", flush=True)
    image = build_image("ism_power", sources=SOURCES, defines=DEFINES[variant], build_dir="build/power")
    run_image(image, "power_tests", testcase=testcase, seed=seed, extra_env={"POWER_SEED": seed, **(env or {})})
    print(f"power: {testcase} passed", flush=True)


@pytest.mark.parametrize("testcase, seed", SMALL_CASES)
def test_small(testcase, seed):
    run("small", testcase, seed)


@pytest.mark.parametrize("testcase, seed", LARGE_CASES)
def test_large(testcase, seed):
    run("large", testcase, seed)


@pytest.mark.parametrize("variant, seed", [(v, s) for v, seeds in RANDOM_SEEDS.items() for s in seeds])
def test_random_traffic(variant, seed):
    run(variant, "random_traffic", seed)
