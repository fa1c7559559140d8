# Build and run helpers for the write-path unit tests

from pathlib import Path
from xml.etree import ElementTree

import pytest
import cocotb_tools.runner as cocotb_runner

HERE = Path(__file__).resolve().parent
ROOT = HERE.parents[2]
BUILD_ROOT = ROOT / "build" / "write"
BUILD_ARGS = ["--assert", "-Wall", "-Wno-lint", "-Wno-style", "-j", "2", "--x-assign", "unique", "--x-initial", "unique"]
DEFINES = {"large": {}, "small": {"ISM_BUILD_SMALL": 1}, "formal": {"ISM_BUILD_FORMAL": 1}}

_built = set()


def build(toplevel, sources, variant):
    """Build one top level at one size, once per session."""
    directory = BUILD_ROOT / f"{toplevel}_{variant}"
    if directory not in _built:
        print(f"write: building {toplevel}, {variant} size, in {directory}", flush=True)
        cocotb_runner.MAX_PARALLEL_BUILD_JOBS = 2
        runner = cocotb_runner.get_runner("verilator")
        runner.build(
            sources=[HERE / "waivers.vlt", ROOT / "rtl" / "ism_pkg.sv"] + [ROOT / "rtl" / name for name in sources],
            defines=DEFINES[variant],
            hdl_toplevel=toplevel,
            build_args=BUILD_ARGS,
            build_dir=directory,
            timescale=("1ns", "1ps"),
            log_file=directory / "build.log",
        )
        _built.add(directory)
    return directory


def run(toplevel, sources, variant, test_module, testcase, seed, env_name):
    """Run one cocotb test and fail unless the results file shows it passed."""
    directory = build(toplevel, sources, variant)
    test_dir = directory / f"{testcase}-{seed}"
    test_dir.mkdir(parents=True, exist_ok=True)
    results = test_dir / "results.xml"
    results.unlink(missing_ok=True)
    print(f"write: running {testcase} on {toplevel}, seed {seed}", flush=True)
    runner = cocotb_runner.get_runner("verilator")
    try:
        runner.test(
            test_module=test_module,
            hdl_toplevel=toplevel,
            hdl_toplevel_lang="verilog",
            testcase=testcase,
            seed=seed,
            plusargs=["+verilator+rand+reset+2", f"+verilator+seed+{seed}"],
            extra_env={env_name: str(seed)},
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
    print(f"write: {testcase} passed", flush=True)
