# Ingress unit testbench runner

import sys
from pathlib import Path

import pytest

from sim import build as build_image, run as run_image

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE))
SOURCES = ["dv/unit/write/waivers.vlt", "rtl/ism_pkg.sv", "rtl/ism_check_enable.sv", "rtl/ism_ingress.sv"]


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
    print(f"ingress: running {testcase} on the large size, seed {seed}", flush=True)
    image = build_image("ism_ingress", sources=SOURCES, build_dir="build/ingress")
    run_image(image, "ingress_tests", testcase=testcase, seed=seed, extra_env={"INGRESS_SEED": seed})
    print(f"ingress: {testcase} passed", flush=True)
