# Page audit unit testbench runner

import sys
from pathlib import Path

import pytest

from sim import build as build_image, run as run_image

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE))
SOURCES = ["dv/unit/audit/waivers.vlt", "rtl/ism_pkg.sv", "rtl/ism_csr_pkg.sv", "rtl/ism_check_enable.sv", "rtl/ism_sram_1r1w.sv",
           "rtl/ism_audit_bank.sv", "rtl/ism_audit_scan.sv", "rtl/ism_audit.sv"]
DEFINES = {"large": {}, "small": {"ISM_BUILD_SMALL": 1}}

CASES = [
    ("random_traffic", 601),
    ("page_faults", 602),
    ("count_audit", 603),
    ("sweep_traffic", 604),
    ("sweep_after_reset", 605),
    ("sweep_writer_hold", 608),
    ("rebuild", 606),
    ("full_double_alloc", 607),
]


def run(variant, testcase, seed, env=None):
    """Run one cocotb test on one build through the shared runner, which fails unless it passed."""
    print(f"audit: running {testcase} on the {variant} build, seed {seed}", flush=True)
    image = build_image("ism_audit", sources=SOURCES, defines=DEFINES[variant], build_dir="build/audit")
    run_image(image, "audit_tests", testcase=testcase, seed=seed, extra_env={"AUDIT_SEED": seed, **(env or {})})
    print(f"audit: {testcase} passed", flush=True)


@pytest.mark.parametrize("testcase, seed", CASES)
def test_small(testcase, seed):
    run("small", testcase, seed)


@pytest.mark.parametrize("testcase, seed", CASES)
def test_large(testcase, seed):
    run("large", testcase, seed + 100)
