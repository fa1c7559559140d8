# Queue unit testbench runner

import os
from pathlib import Path
from xml.etree import ElementTree

import pytest
import cocotb_tools.runner as cocotb_runner

HERE = Path(__file__).resolve().parent
ROOT = HERE.parents[2]
BUILD = ROOT / "build" / "queue"
RTL = ROOT / "rtl"
UNIT_FILES = [
    "ism_pkg.sv",
    "ism_sram_1rw.sv",
    "ism_sram_1r1w.sv",
    "ism_queue_enqueue.sv",
    "ism_queue_copy_pool.sv",
    "ism_queue_copy_store.sv",
    "ism_queue_frame_state.sv",
    "ism_queue_release.sv",
    "ism_queue_cut_through.sv",
    "ism_queue.sv",
]
DEFINES = {"large": {}, "small": {"ISM_BUILD_SMALL": 1}, "formal": {"ISM_BUILD_FORMAL": 1}}

_built = set()


def build(top, size):
    """Build one top level at one size, once per session."""
    directory = BUILD / f"{top}-{size}"
    if (top, size) not in _built:
        print(f"queue: building {top} at the {size} size in {directory}", flush=True)
        cocotb_runner.MAX_PARALLEL_BUILD_JOBS = 2
        runner = cocotb_runner.get_runner("verilator")
        runner.build(
            sources=[HERE / "waivers.vlt"] + [RTL / name for name in UNIT_FILES],
            defines=DEFINES[size],
            hdl_toplevel=top,
            build_args=["--assert", "-j", "2", "--x-assign", "unique", "--x-initial", "unique"],
            build_dir=directory,
            timescale=("1ns", "1ps"),
            log_file=directory / "build.log",
        )
        _built.add((top, size))
    return directory


def run(top, size, module, testcase, seed):
    """Run one cocotb test and fail unless the results file shows it passed."""
    directory = build(top, size)
    test_dir = directory / f"{testcase}-{seed}"
    test_dir.mkdir(parents=True, exist_ok=True)
    results = test_dir / "results.xml"
    results.unlink(missing_ok=True)
    print(f"queue: running {testcase} on {top} at the {size} size, seed {seed}", flush=True)
    runner = cocotb_runner.get_runner("verilator")
    try:
        runner.test(
            test_module=module,
            hdl_toplevel=top,
            hdl_toplevel_lang="verilog",
            testcase=testcase,
            seed=seed,
            plusargs=["+verilator+rand+reset+2", f"+verilator+seed+{seed}"],
            extra_env={"QUEUE_SIZE": size, "QUEUE_SEED": str(seed),
                       **{name: value for name, value in os.environ.items() if name.startswith("QUEUE_DEBUG")}},
            build_dir=directory,
            test_dir=test_dir,
            results_xml=str(results),
            timescale=("1ns", "1ps"),
            log_file=test_dir / "sim.log",
        )
    except (RuntimeError, SystemExit) as error:
        pytest.fail(f"{testcase}: simulator ended with {error!r}, log {test_dir / 'sim.log'}")
    assert results.is_file(), f"{testcase}: no results file, log {test_dir / 'sim.log'}"
    cases = list(ElementTree.parse(results).getroot().iter("testcase"))
    assert cases, f"{testcase}: no test ran, log {test_dir / 'sim.log'}"
    failed = [
        case.get("name") for case in cases if case.find("failure") is not None or case.find("error") is not None
    ]
    assert not failed, f"failed: {failed}, log {test_dir / 'sim.log'}"
    print(f"queue: {testcase} passed", flush=True)


@pytest.mark.parametrize("testcase", ["random_operations", "one_entry_back_to_back"])
def test_frame_state(testcase):
    run("ism_queue_frame_state", "small", "frame_state_tests", testcase, seed=3)


@pytest.mark.parametrize("size", ["small", "formal"])
@pytest.mark.parametrize(
    "testcase",
    ["random_traffic", "broadcast_finish_burst", "backlog_flag", "pool_exhaustion", "pool_cache_refill", "fix_race",
     "writer_end_after_handover", "grant_at_first_ready"],
)
def test_queue(size, testcase):
    if testcase == "pool_exhaustion" and size != "formal":
        pytest.skip("the pool holds 8192 entries at the small size; exhaustion runs at the formal size")
    if testcase == "pool_cache_refill" and size != "formal":
        pytest.skip("the pool holds 8192 entries at the small size; the cache refill burst runs at the formal size")
    if testcase == "fix_race" and size == "formal":
        pytest.skip("with two ports every fix is written before a fetch can reach its entry")
    run("ism_queue", size, "queue_tests", testcase, seed=5)
