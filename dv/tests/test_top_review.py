# Directed tests of the design-review cases

import sys
from pathlib import Path

import pytest

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

from tb.bench import run_top  # noqa: E402

TESTS = Path(__file__).resolve().parents[1] / "tb" / "review_tests.py"


@pytest.mark.parametrize("which", ["small"])
def test_top_review_staggered_multicast(which):
    run_top(which, TESTS, "staggered_multicast")


@pytest.mark.parametrize("which", ["small"])
def test_top_review_cut_through_close_walker(which):
    run_top(which, TESTS, "cut_through_close_walker")


@pytest.mark.parametrize("which", ["small"])
def test_top_review_broadcast_back_to_back(which):
    run_top(which, TESTS, "broadcast_back_to_back")


@pytest.mark.parametrize("which", ["small"])
def test_top_review_link_error_walker(which):
    run_top(which, TESTS, "link_error_walker")
