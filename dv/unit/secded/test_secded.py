# SECDED unit test runner

import os
import sys
from pathlib import Path
from xml.etree import ElementTree

import cocotb_tools.runner
import pytest
from cocotb_tools.runner import get_runner

HERE = Path(__file__).resolve().parent
ROOT = HERE.parents[2]
BUILD = ROOT / "build" / "link" / "secded"

sys.path.insert(0, str(HERE))


def failures(results):
    root = ElementTree.parse(results).getroot()
    cases = list(root.iter("testcase"))
    failed = [case.get("name") for case in cases if case.find("failure") is not None or case.find("error") is not None]
    return len(cases), failed


# Page IDs of the large, small and formal builds
@pytest.mark.parametrize("data_w,seed", [(15, 101), (13, 102), (5, 103)])
def test_secded(data_w, seed):
    cocotb_tools.runner.MAX_PARALLEL_BUILD_JOBS = 2
    runner = get_runner("verilator")
    build_dir = BUILD / f"w{data_w}"
    runner.build(
        sources=[HERE / "waivers.vlt", ROOT / "rtl/ism_pkg.sv", ROOT / "rtl/ism_secded_encode.sv", ROOT / "rtl/ism_secded_decode.sv", HERE / "tb_secded.sv"],
        hdl_toplevel="tb_secded",
        parameters={"DATA_W": data_w},
        build_args=["--assert", "-j", "2"],
        build_dir=build_dir,
        timescale=("1ns", "1ps"),
    )
    results = build_dir / "results.xml"
    results.unlink(missing_ok=True)
    runner.test(
        hdl_toplevel="tb_secded",
        test_module="secded_tests",
        test_dir=build_dir,
        build_dir=build_dir,
        seed=seed,
        results_xml=str(results),
        timescale=("1ns", "1ps"),
        extra_env={"PYTHONPATH": str(HERE) + os.pathsep + os.environ.get("PYTHONPATH", "")},
    )
    assert results.is_file(), "no results file"
    ran, failed = failures(results)
    assert ran > 0, "no test ran"
    assert not failed, f"failed: {failed}"
