# Allocator unit testbench runner

import os
import sys
from pathlib import Path
from xml.etree import ElementTree

import pytest
import cocotb_tools.runner as cocotb_runner

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE))
ROOT = HERE.parents[2]
BUILD = ROOT / "build" / "alloc"
SOURCES = [HERE / "package_waivers.vlt"] + [
    ROOT / "rtl" / name for name in ("ism_pkg.sv", "ism_alloc_bank.sv", "ism_alloc.sv")
]
DEFINES = {"large": {}, "small": {"ISM_BUILD_SMALL": 1}, "formal": {"ISM_BUILD_FORMAL": 1}}

_built = set()


def build(variant):
    """Build the allocator for one size, once per session."""
    directory = BUILD / variant
    if variant not in _built:
        print(f"alloc: building the {variant} size in {directory}", flush=True)
        cocotb_runner.MAX_PARALLEL_BUILD_JOBS = 2
        runner = cocotb_runner.get_runner("verilator")
        runner.build(
            sources=SOURCES,
            defines=DEFINES[variant],
            hdl_toplevel="ism_alloc",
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
    print(f"alloc: running {testcase} on the {variant} size, seed {seed}", flush=True)
    runner = cocotb_runner.get_runner("verilator")
    try:
        runner.test(
            test_module="alloc_tests",
            hdl_toplevel="ism_alloc",
            hdl_toplevel_lang="verilog",
            testcase=testcase,
            seed=seed,
            plusargs=["+verilator+rand+reset+2", f"+verilator+seed+{seed}"],
            extra_env={"ALLOC_SEED": str(seed), **(env or {})},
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
    print(f"alloc: {testcase} passed", flush=True)


@pytest.mark.parametrize("testcase", ["random_traffic", "steady_stream", "power_masks"])
def test_formal_size(testcase):
    run("formal", testcase, seed=11)


def test_small_random_traffic():
    run("small", "random_traffic", seed=23, env={"ALLOC_AWAKE": "2", "ALLOC_CYCLES": "6000"})


def test_small_steady_stream():
    run("small", "steady_stream", seed=29, env={"ALLOC_CYCLES": "2000"})


def test_small_uncorrectable_pop():
    run("small", "uncorrectable_pop", seed=31)


def test_small_list_refill_rate():
    run("small", "list_refill_rate", seed=47)


def test_small_push_during_pop():
    run("small", "push_during_pop", seed=53, env={"ALLOC_CYCLES": "3000"})


def test_large_random_traffic():
    run("large", "random_traffic", seed=37, env={"ALLOC_AWAKE": "1", "ALLOC_CYCLES": "5000"})


if os.environ.get("ALLOC_EXTRA_SEEDS"):

    @pytest.mark.parametrize("seed", range(100, 100 + int(os.environ["ALLOC_EXTRA_SEEDS"])))
    def test_small_random_seeds(seed):
        run("small", "random_traffic", seed=seed, env={"ALLOC_AWAKE": "2", "ALLOC_CYCLES": "6000"})
