# Unicast smoke test of the top level on the four-state simulator

import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

import sim  # noqa: E402
from tb.bench import run_top  # noqa: E402

SMOKE_TEST = Path(__file__).resolve().with_name("test_top_smoke.py")


def test_top_smoke_four_state(monkeypatch):
    # Select the four-state simulator for this build and run only, through SIM
    monkeypatch.setenv("SIM", sim.four_state_simulator())

    # Run the smoke test from a start state where every register is unknown
    run_top("small", SMOKE_TEST, "unicast_lengths")
