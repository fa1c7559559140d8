# Queue unit testbench runner

import sys
from pathlib import Path

import pytest

from sim import build as build_image, run as run_image

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE))
RTL = HERE.parents[2] / "rtl"
SOURCES = ["dv/unit/queue/waivers.vlt", "rtl/ism_pkg.sv", "rtl/ism_check_enable.sv", "rtl/ism_look_back.sv",
           "rtl/ism_sram_1rw.sv", "rtl/ism_sram_1r1w.sv"]
SOURCES += [f"rtl/{path.name}" for path in sorted(RTL.glob("ism_queue*.sv"))]
DEFINES = {"large": {}, "small": {"ISM_BUILD_SMALL": 1}, "formal": {"ISM_BUILD_FORMAL": 1}}


def run(top, size, module, testcase, seed):
    """Run one cocotb test on one size through the shared runner, which fails unless it passed."""
    print(f"queue: running {testcase} on {top} at the {size} size, seed {seed}", flush=True)
    image = build_image(top, sources=SOURCES, defines=DEFINES[size], build_dir=f"build/queue-{size}")
    run_image(image, module, testcase=testcase, seed=seed, extra_env={"QUEUE_SIZE": size, "QUEUE_SEED": seed})
    print(f"queue: {testcase} passed", flush=True)


@pytest.mark.parametrize("testcase", ["random_operations", "word_neighbours", "flush_slots", "one_entry_back_to_back",
                                      "writer_end_meets_last_copy", "lone_finish_before_writer_end",
                                      "head_reused_from_random_contents", "macro_accesses"])
def test_frame_state(testcase):
    run("ism_queue_frame_state", "small", "frame_state_tests", testcase, seed=3)


@pytest.mark.parametrize("size", ["small", "formal"])
@pytest.mark.parametrize(
    "testcase",
    ["random_traffic", "broadcast_finish_burst", "distinct_last_finish_burst", "backlog_flag", "pool_exhaustion", "pool_cache_refill", "fix_race",
     "writer_end_after_handover", "refused_copy_granted_last", "grant_at_first_ready", "enqueue_behind_grant", "flush_idle_queue",
     "flush_meets_grant", "flush_meets_enqueue", "flush_multicast_reader", "flush_bound_copy",
     "flush_meets_writer_end", "walker_cut_meets_writer_end", "flush_refused",
     "flush_under_load", "random_traffic_with_flushes", "release_backlog"],
)
def test_queue(size, testcase):
    if testcase == "pool_exhaustion" and size != "formal":
        pytest.skip("the pool holds 8192 entries at the small size; exhaustion runs at the formal size")
    if testcase == "pool_cache_refill" and size != "formal":
        pytest.skip("the pool holds 8192 entries at the small size; the cache refill burst runs at the formal size")
    if testcase == "fix_race" and size == "formal":
        pytest.skip("with two ports every fix is written before a fetch can reach its entry")
    if testcase == "release_backlog" and size == "formal":
        pytest.skip("with 32 pages and two walkers the release output never fills while a finish waits")
    run("ism_queue", size, "queue_tests", testcase, seed=5)


def test_queue_large_flush_under_load():
    # Twelve ports give the heaviest grant load on a flush
    run("ism_queue", "large", "queue_tests", "flush_under_load", seed=5)


def test_queue_large_broadcast_finish_burst():
    # Twelve finishes of one frame raised in one cycle end in one readers' operation
    run("ism_queue", "large", "queue_tests", "broadcast_finish_burst", seed=5)


def test_queue_large_distinct_last_finish_burst():
    # Twelve last finishes of twelve frames raised in one cycle take twelve readers' operations
    run("ism_queue", "large", "queue_tests", "distinct_last_finish_burst", seed=5)


def test_queue_large_release_backlog():
    # Twelve walkers hold the most finishes while reclaim is held
    run("ism_queue", "large", "queue_tests", "release_backlog", seed=5)


def test_queue_large_release_backlog_saturated():
    run("ism_queue", "large", "queue_tests", "release_backlog_saturated", seed=5)
