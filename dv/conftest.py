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


# Tests of over a minute in the last full run, longest first. The eight share cases are separate
# tests of about a minute each.
LONGEST = (
    "test_top_power.py::test_top_idle_power[large]",
    "test_admit.py::test_admit[large-fair_share]",
    "test_top_power.py::test_top_idle_power[small]",
    "test_top_register_access.py::test_top_register_access[small-access_types]",
    "test_top_rate.py::test_top_line_rate_64[large]",
    "test_top_registers.py::test_top_reset_values[large]",
)


def pytest_collection_modifyitems(config, items):
    # Start the longest tests first, so that no worker takes one up near the end
    def rank(item):
        return next((index for index, name in enumerate(LONGEST) if item.nodeid.endswith(name)), len(LONGEST))

    items.sort(key=rank)
