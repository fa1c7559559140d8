# Link memory unit test runner

import sys
from pathlib import Path

import pytest

from sim import build as build_image, run as run_image

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE))
SOURCES = [
    "dv/unit/link/waivers.vlt",
    "rtl/ism_pkg.sv",
    "rtl/ism_csr_pkg.sv",
    "rtl/ism_check_enable.sv",
    "rtl/ism_look_back.sv",
    "rtl/ism_sram_1rw.sv",
    "rtl/ism_secded_encode.sv",
    "rtl/ism_secded_decode.sv",
    "rtl/ism_light_sleep.sv",
    "rtl/ism_link_bank.sv",
    "rtl/ism_link_inject.sv",
    "rtl/ism_link_scrub.sv",
    "rtl/ism_link.sv",
]
DEFINES = {
    "small": {"ISM_BUILD_SMALL": 1},
    "formal": {"ISM_BUILD_FORMAL": 1},
    "small_wake_2": {"ISM_BUILD_SMALL": 1, "ISM_LIGHT_SLEEP_WAKE": 2},
}
WAKE = {"small_wake_2": 2}


@pytest.mark.parametrize("variant, seed", [("small", 211), ("formal", 212), ("small_wake_2", 213)])
def test_link(variant, seed):
    print(f"link: running the link tests on the {variant} size, seed {seed}", flush=True)
    image = build_image("ism_link", sources=SOURCES, defines=DEFINES[variant], build_dir="build/link")
    run_image(image, "link_tests", seed=seed, extra_env={"LINK_WAKE": WAKE.get(variant, 1)})
    print(f"link: {variant} size passed", flush=True)
