# Link memory unit test runner

import os
import sys
from pathlib import Path
from xml.etree import ElementTree

import cocotb_tools.runner
import pytest
from cocotb_tools.runner import get_runner

HERE = Path(__file__).resolve().parent
ROOT = HERE.parents[2]
BUILD = ROOT / "build" / "link" / "link"
SOURCES = [
    HERE / "waivers.vlt",
    ROOT / "rtl/ism_pkg.sv",
    ROOT / "rtl/ism_sram_1rw.sv",
    ROOT / "rtl/ism_secded_encode.sv",
    ROOT / "rtl/ism_secded_decode.sv",
    ROOT / "rtl/ism_link_bank.sv",
    ROOT / "rtl/ism_link.sv",
]


def failures(results):
    root = ElementTree.parse(results).getroot()
    cases = list(root.iter("testcase"))
    failed = [case.get("name") for case in cases if case.find("failure") is not None or case.find("error") is not None]
    return len(cases), failed


@pytest.mark.parametrize("build,seed", [("ISM_BUILD_SMALL", 211), ("ISM_BUILD_FORMAL", 212)])
def test_link(build, seed):
    cocotb_tools.runner.MAX_PARALLEL_BUILD_JOBS = 2
    runner = get_runner("verilator")
    build_dir = BUILD / build.lower()
    runner.build(
        sources=SOURCES,
        hdl_toplevel="ism_link",
        defines={build: 1},
        build_args=["--assert", "-j", "2", "--x-assign", "unique", "--x-initial", "unique"],
        build_dir=build_dir,
        timescale=("1ns", "1ps"),
    )
    results = build_dir / "results.xml"
    results.unlink(missing_ok=True)
    runner.test(
        hdl_toplevel="ism_link",
        test_module="link_tests",
        test_dir=build_dir,
        build_dir=build_dir,
        seed=seed,
        plusargs=["+verilator+rand+reset+2", f"+verilator+seed+{seed}"],
        results_xml=str(results),
        timescale=("1ns", "1ps"),
        extra_env={"PYTHONPATH": str(HERE) + os.pathsep + os.environ.get("PYTHONPATH", "")},
    )
    assert results.is_file(), "no results file"
    ran, failed = failures(results)
    assert ran > 0, "no test ran"
    assert not failed, f"failed: {failed}"
