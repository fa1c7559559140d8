# Allocator unit testbench runner

import os
import sys
from pathlib import Path

import pytest

from sim import build as build_image, run as run_image

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE))
SOURCES = [
    "dv/unit/alloc/package_waivers.vlt",
    "rtl/ism_pkg.sv",
    "rtl/ism_csr_pkg.sv",
    "rtl/ism_check_enable.sv",
    "rtl/ism_look_back.sv",
    "rtl/ism_sram_1r1w.sv",
    "rtl/ism_alloc_bank.sv",
    "rtl/ism_alloc.sv",
    "rtl/ism_audit_bank.sv",
    "rtl/ism_audit_scan.sv",
    "rtl/ism_audit.sv",
    "dv/unit/alloc/ism_alloc_unit.sv",
]
DEFINES = {"large": {}, "small": {"ISM_BUILD_SMALL": 1}, "formal": {"ISM_BUILD_FORMAL": 1}}


def run(variant, testcase, seed, env=None):
    """Run one cocotb test on one size through the shared runner, which fails unless it passed."""
    print(f"alloc: running {testcase} on the {variant} size, seed {seed}", flush=True)
    image = build_image("ism_alloc_unit", sources=SOURCES, defines=DEFINES[variant], build_dir="build/alloc")
    run_image(image, "alloc_tests", testcase=testcase, seed=seed, extra_env={"ALLOC_SEED": seed, **(env or {})})
    print(f"alloc: {testcase} passed", flush=True)


@pytest.mark.parametrize("testcase", ["random_traffic", "steady_stream", "power_masks", "drain_start_pop"])
def test_formal_size(testcase):
    run("formal", testcase, seed=11)


def test_small_random_traffic():
    run("small", "random_traffic", seed=23, env={"ALLOC_AWAKE": "2", "ALLOC_CYCLES": "6000"})


def test_small_steady_stream():
    run("small", "steady_stream", seed=29, env={"ALLOC_CYCLES": "2000"})


def test_small_uncorrectable_pop():
    run("small", "uncorrectable_pop", seed=31)


def test_small_list_refill_rate():
    run("small", "list_refill_rate", seed=47)


def test_small_push_during_pop():
    run("small", "push_during_pop", seed=53, env={"ALLOC_CYCLES": "3000"})


def test_small_double_free():
    run("small", "double_free", seed=59)


def test_small_rebuild_free_push():
    run("small", "rebuild_free_push", seed=61)


def test_small_sweep_smoke():
    run("small", "sweep_smoke", seed=67)


def test_small_drain_start_pop():
    run("small", "drain_start_pop", seed=71)


def test_small_full_slots():
    run("small", "full_slots", seed=73)


def test_large_random_traffic():
    run("large", "random_traffic", seed=37, env={"ALLOC_AWAKE": "1", "ALLOC_CYCLES": "5000"})


if os.environ.get("ALLOC_EXTRA_SEEDS"):

    @pytest.mark.parametrize("seed", range(100, 100 + int(os.environ["ALLOC_EXTRA_SEEDS"])))
    def test_small_random_seeds(seed):
        run("small", "random_traffic", seed=seed, env={"ALLOC_AWAKE": "2", "ALLOC_CYCLES": "6000"})
