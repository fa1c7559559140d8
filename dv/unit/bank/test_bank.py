# Packet bank unit testbench runner

import sys
from pathlib import Path

import pytest

from sim import build as build_image, run as run_image

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE))
SOURCES = [
    "dv/unit/bank/bank_waivers.vlt",
    "rtl/ism_pkg.sv",
    "rtl/ism_check_enable.sv",
    "rtl/ism_look_back.sv",
    "rtl/ism_clock_gate.sv",
    "rtl/ism_light_sleep.sv",
    "rtl/ism_sram_1rw.sv",
    "rtl/ism_bank_arbiter.sv",
    "rtl/ism_bank_slice.sv",
    "rtl/ism_bank_return_group.sv",
    "rtl/ism_bank_return.sv",
    "rtl/ism_bank.sv",
]
DEFINES = {
    "large": {},
    "small": {"ISM_BUILD_SMALL": 1},
    "small_wake_2": {"ISM_BUILD_SMALL": 1, "ISM_LIGHT_SLEEP_WAKE": 2},
}
WAKE = {"small_wake_2": 2}
CASES = [
    ("small", "random_traffic", 501),
    ("small", "full_rate", 502),
    ("small", "read_after_write", 503),
    ("small", "sleep_exit", 504),
    ("small", "shutdown", 505),
    ("small_wake_2", "random_traffic", 511),
    ("small_wake_2", "sleep_exit", 514),
    ("small_wake_2", "shutdown", 515),
    ("large", "random_traffic", 601),
    ("large", "full_rate", 602),
    ("large", "shutdown", 603),
]


@pytest.mark.parametrize("variant, testcase, seed", CASES)
def test_bank(variant, testcase, seed):
    print(f"bank: running {testcase} on the {variant} build, seed {seed}", flush=True)
    image = build_image("ism_bank", sources=SOURCES, defines=DEFINES[variant], build_dir=f"build/bank_{variant}")
    wake = WAKE.get(variant, 1)
    run_image(image, "bank_tests", testcase=testcase, seed=seed, extra_env={"BANK_SEED": seed, "BANK_WAKE": wake})
    print(f"bank: {testcase} on the {variant} build passed", flush=True)
