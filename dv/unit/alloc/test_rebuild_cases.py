# Free-list rebuild case runner

import os
import sys
from pathlib import Path

import pytest

from sim import build as build_image, run as run_image

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE))
from test_alloc import DEFINES, SOURCES  # noqa: E402


def run(testcase, seed):
    """Run one rebuild case on the small size through the shared runner, which fails unless it passed."""
    print(f"rebuild cases: running {testcase}, seed {seed}", flush=True)
    image = build_image("ism_alloc_unit", sources=SOURCES, defines=DEFINES["small"], build_dir="build/alloc")
    run_image(image, "rebuild_case_tests", testcase=testcase, seed=seed, extra_env={"ALLOC_SEED": seed, "REBUILD_TRACE": os.environ.get("REBUILD_TRACE", "")})
    print(f"rebuild cases: {testcase} passed", flush=True)


@pytest.mark.parametrize("testcase", ["ce5_pop_in_cut_cycle", "ce6_push_in_cut_cycle", "ce7_free_meets_scan"])
def test_rebuild_case(testcase):
    run(testcase, seed=71)
