# SECDED unit test runner

import sys
from pathlib import Path

import pytest

from sim import build as build_image, run as run_image

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE))
SOURCES = [
    "dv/unit/secded/waivers.vlt",
    "rtl/ism_pkg.sv",
    "rtl/ism_secded_encode.sv",
    "rtl/ism_secded_decode.sv",
    "dv/unit/secded/tb_secded.sv",
]


# Page IDs of the large, small and formal builds
@pytest.mark.parametrize("data_w, seed", [(15, 101), (13, 102), (5, 103)])
def test_secded(data_w, seed):
    print(f"secded: running the codec tests on {data_w}-bit words, seed {seed}", flush=True)
    image = build_image("tb_secded", sources=SOURCES, parameters={"DATA_W": data_w}, build_dir="build/secded")
    run_image(image, "secded_tests", seed=seed)
    print(f"secded: {data_w}-bit words passed", flush=True)
