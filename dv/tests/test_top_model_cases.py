# Directed tests of the protocol-model counterexamples at the top level

import sys
from pathlib import Path

import pytest

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

from tb.bench import run_top  # noqa: E402

TESTS = Path(__file__).resolve().parents[1] / "tb" / "model_case_tests.py"


@pytest.mark.parametrize("which", ["small"])
def test_top_model_case_cut_through_order(which):
    run_top(which, TESTS, "cut_through_behind_store_and_forward")
