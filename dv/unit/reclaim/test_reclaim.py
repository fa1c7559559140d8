# Reclaim unit testbench runner

import sys
from pathlib import Path

import pytest

from sim import build as build_image, run as run_image

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE))
SOURCES = ["dv/unit/reclaim/package_waivers.vlt", "rtl/ism_pkg.sv", "rtl/ism_check_enable.sv", "rtl/ism_look_back.sv",
           "rtl/ism_reclaim.sv"]
DEFINES = {"large": {}, "small": {"ISM_BUILD_SMALL": 1}, "formal": {"ISM_BUILD_FORMAL": 1}}


def run(variant, testcase, seed, env=None):
    """Run one cocotb test on one size through the shared runner, which fails unless it passed."""
    print(f"reclaim: running {testcase} on the {variant} size, seed {seed}", flush=True)
    image = build_image("ism_reclaim", sources=SOURCES, defines=DEFINES[variant], build_dir="build/reclaim")
    run_image(image, "reclaim_tests", testcase=testcase, seed=seed, extra_env={"RECLAIM_SEED": seed, **(env or {})})
    print(f"reclaim: {testcase} passed", flush=True)


@pytest.mark.parametrize("testcase", ["chains_with_backpressure", "uncorrectable_read", "page_rate"])
def test_small_size(testcase):
    run("small", testcase, seed=41)


def test_large_chains_with_backpressure():
    run("large", "chains_with_backpressure", seed=43)
