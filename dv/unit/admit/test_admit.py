# Admission unit testbench runner

import sys
from pathlib import Path

import pytest

from sim import build as build_image, run as run_image

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE))

from admit_model import COMMIT_MARGIN, AdmitModel, Cell, reset_settings  # noqa: E402

SOURCES = [
    "dv/unit/admit/package_waivers.vlt",
    "rtl/ism_pkg.sv",
    "rtl/ism_check_enable.sv",
    "rtl/ism_look_back.sv",
    "rtl/ism_clock_gate.sv",
    "rtl/ism_admit_sum_tree.sv",
    "rtl/ism_admit_threshold.sv",
    "rtl/ism_admit_return.sv",
    "rtl/ism_admit_charge.sv",
    "rtl/ism_admit_candidate.sv",
    "rtl/ism_admit_uncharged.sv",
    "rtl/ism_admit.sv",
]
DEFINES = {"large": {}, "small": {"ISM_BUILD_SMALL": 1}}
CASES = [
    "fair_share",
    "scheduled_reservation",
    "ingress_limit",
    "colors_and_backlog",
    "multicast_refusals",
    "walker_returns_together",
    "settings_under_traffic",
    "candidate_use",
    "random_traffic",
    "flush_cuts",
    "refused_cut_through_charged",
    "refused_cut_through_stored",
    "cuts_back_to_back",
    "uncharged_sources",
    "uncharged_reset",
    "cut_meets_frame_end",
]
SEEDS = {"large": 41, "small": 43}


def run(build, testcase, seed, env=None):
    """Run one cocotb test on one build through the shared runner, which fails unless it passed."""
    print(f"admit: running {testcase} on the {build} build, seed {seed}", flush=True)
    image = build_image("ism_admit", sources=SOURCES, defines=DEFINES[build], build_dir=f"build/admit_{build}")
    run_image(image, "admit_tests", testcase=testcase, seed=seed, extra_env={"ADMIT_SEED": seed, **(env or {})})
    print(f"admit: {testcase} passed on the {build} build", flush=True)


@pytest.mark.parametrize("testcase", CASES)
@pytest.mark.parametrize("build", ["large", "small"])
def test_admit(build, testcase):
    run(build, testcase, seed=SEEDS[build] + CASES.index(testcase))


@pytest.mark.parametrize("seed", [101, 202])
def test_admit_random_seeds(seed):
    run("small", "random_traffic", seed=seed, env={"ADMIT_CYCLES": "4000"})


def test_reserved_pages_with_discarded_scheduled_frames():
    """Best effort never holds a reserved page. Four discarded 256-cell scheduled frames that wait for reclaim
    while the shared pool is nearly full leave fewer free pages than unused reservations, but free and
    uncharged pages together still cover them."""
    ports, classes, pages = 6, 8, 8192
    model = AdmitModel(ports, classes, pages)
    settings = reset_settings(ports, classes, pages)
    scheduled = classes - 1
    queue = model.queue_of(0, scheduled)
    settings.reservation[queue] = 1024
    settings.shared_size = pages - COMMIT_MARGIN - 1024
    settings.profiles[0].green = 3
    allocated = 0

    # Fill the scheduled reservation with four frames, then the shared pool with best effort
    for frame in range(4):
        for index in range(256):
            cell = Cell(port=1 + frame, first=index == 0, last=False, port_map=1, klass=scheduled, color=0)
            model.step(settings, settings, settings.shared_size, False, cell, {0: True}, [], None, False)
            allocated += 1
    for index in range(settings.shared_size):
        cell = Cell(port=5, first=True, last=True, port_map=1 << (index % 5 + 1), klass=0, color=0)
        _, options = model.options(settings, settings.shared_size, False, cell)
        chosen = {copy: True in {taken for taken, _ in allowed} for copy, allowed in options.items()}
        model.step(settings, settings, settings.shared_size, False, cell, chosen, [], None, False)
        allocated += any(chosen.values())

    # The scheduled frames end on an ingress error, so their pages wait for reclaim uncharged
    for frame in range(4):
        cell = Cell(port=1 + frame, first=False, last=True, port_map=1, klass=scheduled, color=0, discard=True)
        model.step(settings, settings, settings.shared_size, False, cell, {0: False}, [], None, False)
    model.uncharged += 1024
    free = pages - allocated
    unused = model.unused_reserved(settings)
    print(f"admit model: {free} free and {model.uncharged} uncharged pages, {unused} reserved pages not yet used",
          flush=True)
    assert free < unused, "the case no longer shows free pages alone under the unused reservations"
    assert free + model.uncharged >= unused
