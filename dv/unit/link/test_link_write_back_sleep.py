# Link light sleep after a scrubber write-back, runner

import sys
from pathlib import Path

from sim import build as build_image, run as run_image

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE))

from test_link import DEFINES, SOURCES  # noqa: E402


def test_link_write_back_sleep():
    print("link: light sleep after a chain write and after a scrubber write-back", flush=True)
    image = build_image("ism_link", sources=SOURCES, defines=DEFINES["small"], build_dir="build/link")
    run_image(image, "link_write_back_sleep_tests")
    print("link: both writes give the same light-sleep delay", flush=True)
