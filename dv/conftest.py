# Test session set-up

import os
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))

import sim  # noqa: E402


def pytest_report_header(config):
    seeds = f"SEED={os.environ['SEED']}" if os.environ.get("SEED") else "fixed per test"
    coverage = "on" if sim.coverage_enabled() else "off"
    return f"simulator: {sim.simulator()}, seeds: {seeds}, coverage: {coverage}, build jobs: {sim.jobs()}"


# The slowest tests of the last full run, longest first, then those of earlier runs. The eight share
# cases are separate tests of about a minute each.
LONGEST = (
    "test_top_power.py::test_top_idle_power_wake_2[large]",
    "test_top_power.py::test_top_idle_power[large]",
    "test_top_errors.py::test_top_list_cut_rebuild[small]",
    "test_top_reservation_move.py::test_top_reservation_moved[small]",
    "test_top_power.py::test_top_idle_power[small]",
    "test_top_released_frames.py::test_top_released_under_reclaim_backlog[small]",
    "test_top_register_access.py::test_top_register_access[access_types-small]",
    "test_top_rate.py::test_top_line_rate_64[large]",
    "test_top_errors.py::test_top_scrub_random_state[small]",
    "test_top_light_sleep.py::test_top_light_sleep_at_low_load_wake_2[small]",
    "test_top_light_sleep.py::test_top_light_sleep_out_of_reset_wake_2[small]",
    "test_top_overload.py::test_top_scheduled_under_overload[large]",
    "test_top_scrub_power.py::test_top_scrub_power[1-small]",
    "test_top_scrub_power.py::test_top_scrub_power[2-small]",
    "test_top_power.py::test_top_idle_power_wake_2[small]",
    "test_top_registers.py::test_top_register_reset_values[large]",
    "test_top_link_light_sleep.py::test_top_link_light_sleep_wake_2[small]",
    "test_top_accounting.py::test_top_flush_reserved_queue[small]",
    "test_admit.py::test_admit[large-fair_share]",
    "test_top_release_burst.py::test_top_release_burst_distinct_frames",
    "test_top_line_rate_shared.py::test_top_line_rate_shared[cut_through_65]",
    "test_top_line_rate_shared.py::test_top_line_rate_shared[broadcast_65_cut_through]",
    "test_top_line_rate_shared.py::test_top_line_rate_shared[flush_mix]",
    "test_top_accounting.py::test_top_jumbo_discards[small]",
    "test_top_flush.py::test_top_flush_beside_reader[small]",
    "test_top_copy_pool.py::test_top_copy_pool_kept[small]",
    "test_top_fairness.py::test_top_best_effort_share[large-yellow-2]",
    "test_top_cut_copy.py::test_top_cut_copy_link_error_reservation[large]",
    "test_top_apb_reset_write.py::test_top_apb_reset_write[quarter-small]",
    "test_top_apb_reset_write.py::test_top_apb_reset_write[third-small]",
    "test_top_apb_reset_write.py::test_top_apb_reset_write[equal-small]",
    "test_top_apb_reset_write.py::test_top_apb_reset_write[fourfold-small]",
    "test_top_page_stall.py::test_top_page_stall_free[no_stall_light_sleep_on-large]",
    "test_top_page_stall.py::test_top_page_stall_free[no_stall_light_sleep_off-large]",
    "test_top_export_latency.py::test_top_export_latency[large]",
)


def pytest_collection_modifyitems(config, items):
    # Start the longest tests first, each followed by a short one. A worker holds the test it runs and
    # the next one, so two long tests in a row could land on one worker.
    def rank(item):
        return next((index for index, name in enumerate(LONGEST) if item.nodeid.endswith(name)), len(LONGEST))

    longest = sorted((item for item in items if rank(item) < len(LONGEST)), key=rank)
    others = [item for item in items if rank(item) == len(LONGEST)]
    paired = [item for pair in zip(longest, others) for item in pair]
    items[:] = paired + longest[len(others):] + others[len(longest):]
