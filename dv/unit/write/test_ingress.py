# Ingress unit testbench runner

from pathlib import Path
from xml.etree import ElementTree

import pytest
import cocotb_tools.runner as cocotb_runner

HERE = Path(__file__).resolve().parent
ROOT = HERE.parents[2]
BUILD = ROOT / "build" / "write" / "ingress"
SOURCES = [HERE / "waivers.vlt", ROOT / "rtl" / "ism_pkg.sv", ROOT / "rtl" / "ism_ingress.sv"]
BUILD_ARGS = ["--assert", "-Wall", "-Wno-lint", "-Wno-style", "-j", "2", "--x-assign", "unique", "--x-initial", "unique"]

_built = []


def build():
    """Build the ingress port once per session."""
    if not _built:
        print(f"ingress: building in {BUILD}", flush=True)
        cocotb_runner.MAX_PARALLEL_BUILD_JOBS = 2
        runner = cocotb_runner.get_runner("verilator")
        runner.build(
            sources=SOURCES,
            hdl_toplevel="ism_ingress",
            build_args=BUILD_ARGS,
            build_dir=BUILD,
            timescale=("1ns", "1ps"),
            log_file=BUILD / "build.log",
        )
        _built.append(BUILD)
    return BUILD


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
    directory = build()
    test_dir = directory / f"{testcase}-{seed}"
    test_dir.mkdir(parents=True, exist_ok=True)
    results = test_dir / "results.xml"
    results.unlink(missing_ok=True)
    print(f"ingress: running {testcase}, seed {seed}", flush=True)
    runner = cocotb_runner.get_runner("verilator")
    try:
        runner.test(
            test_module="ingress_tests",
            hdl_toplevel="ism_ingress",
            hdl_toplevel_lang="verilog",
            testcase=testcase,
            seed=seed,
            plusargs=["+verilator+rand+reset+2", f"+verilator+seed+{seed}"],
            extra_env={"INGRESS_SEED": str(seed)},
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
    print(f"ingress: {testcase} passed", flush=True)
