# Write pipeline unit testbench runner

import sys
from pathlib import Path

import pytest

from sim import build as build_image, run as run_image

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE))
SOURCES = ["dv/unit/write/waivers.vlt", "rtl/ism_pkg.sv", "rtl/ism_check_enable.sv"] + [
    f"rtl/{path.name}" for path in sorted((HERE.parents[2] / "rtl").glob("ism_write_*.sv"))
]
DEFINES = {"large": {}, "small": {"ISM_BUILD_SMALL": 1}, "formal": {"ISM_BUILD_FORMAL": 1}}


@pytest.mark.parametrize(
    "variant, testcase, seed",
    [
        ("small", "store_and_forward", 19),
        ("small", "mixed_traffic", 23),
        ("small", "speed_check", 29),
        ("small", "refusals", 43),
        ("large", "refusals", 47),
        ("small", "flush_cuts", 53),
        ("small", "queue_cuts", 59),
        ("large", "queue_cuts", 61),
        ("small", "bank_stalls", 31),
        ("small", "page_reuse", 37),
        ("small", "epoch_flips", 67),
        ("large", "epoch_flips", 71),
        ("formal", "page_reuse", 41),
    ],
)
def test_write_pipe(variant, testcase, seed):
    print(f"write: running {testcase} on the {variant} size, seed {seed}", flush=True)
    image = build_image("ism_write_pipe", sources=SOURCES, defines=DEFINES[variant], build_dir="build/write_pipe")
    run_image(image, "write_pipe_tests", testcase=testcase, seed=seed, extra_env={"WRITE_SEED": seed})
    print(f"write: {testcase} passed", flush=True)
