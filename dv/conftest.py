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
