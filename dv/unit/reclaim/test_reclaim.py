# Reclaim unit testbench runner

import sys
from pathlib import Path
from xml.etree import ElementTree

import pytest
import cocotb_tools.runner as cocotb_runner

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE))
ROOT = HERE.parents[2]
BUILD = ROOT / "build" / "reclaim"
SOURCES = [HERE / "package_waivers.vlt", ROOT / "rtl" / "ism_pkg.sv", ROOT / "rtl" / "ism_reclaim.sv"]
DEFINES = {"large": {}, "small": {"ISM_BUILD_SMALL": 1}, "formal": {"ISM_BUILD_FORMAL": 1}}

_built = set()


def build(variant):
    """Build reclaim for one size, once per session."""
    directory = BUILD / variant
    if variant not in _built:
        print(f"reclaim: building the {variant} size in {directory}", flush=True)
        cocotb_runner.MAX_PARALLEL_BUILD_JOBS = 2
        runner = cocotb_runner.get_runner("verilator")
        runner.build(
            sources=SOURCES,
            defines=DEFINES[variant],
            hdl_toplevel="ism_reclaim",
            build_args=["--assert", "-j", "2", "--x-assign", "unique", "--x-initial", "unique"],
            build_dir=directory,
            timescale=("1ns", "1ps"),
            log_file=directory / "build.log",
        )
        _built.add(variant)
    return directory


def run(variant, testcase, seed, env=None):
    """Run one cocotb test and fail unless the results file shows it passed."""
    directory = build(variant)
    test_dir = directory / f"{testcase}-{seed}"
    test_dir.mkdir(parents=True, exist_ok=True)
    results = test_dir / "results.xml"
    results.unlink(missing_ok=True)
    print(f"reclaim: running {testcase} on the {variant} size, seed {seed}", flush=True)
    runner = cocotb_runner.get_runner("verilator")
    try:
        runner.test(
            test_module="reclaim_tests",
            hdl_toplevel="ism_reclaim",
            hdl_toplevel_lang="verilog",
            testcase=testcase,
            seed=seed,
            plusargs=["+verilator+rand+reset+2", f"+verilator+seed+{seed}"],
            extra_env={"RECLAIM_SEED": str(seed), **(env or {})},
            build_dir=directory,
            test_dir=test_dir,
            results_xml=str(results),
            timescale=("1ns", "1ps"),
            log_file=test_dir / "sim.log",
        )
    except (RuntimeError, SystemExit) as error:
        pytest.fail(f"{testcase}: simulator ended with {error!r}, log {test_dir / 'sim.log'}")
    assert results.is_file(), f"{testcase}: no results file"
    cases = list(ElementTree.parse(results).getroot().iter("testcase"))
    assert cases, f"{testcase}: no test ran"
    failed = [case.get("name") for case in cases if case.find("failure") is not None or case.find("error") is not None]
    assert not failed, f"failed: {failed}, log {test_dir / 'sim.log'}"
    print(f"reclaim: {testcase} passed", flush=True)


@pytest.mark.parametrize("testcase", ["chains_with_backpressure", "uncorrectable_read", "page_rate"])
def test_small_size(testcase):
    run("small", testcase, seed=41)


def test_large_chains_with_backpressure():
    run("large", "chains_with_backpressure", seed=43)
