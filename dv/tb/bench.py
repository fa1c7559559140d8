# Build and run helpers for the top-level tests

from pathlib import Path

from sim import build, run

TB_SOURCES = ["dv/tb/ism_tb_checker.sv", "dv/tb/ism_tb_cover.sv", "dv/tb/ism_tb_top.sv"]
BUILDS = ("small", "large")


def build_top(which, defines=None):
    return build("ism_tb_top", filelist=f"rtl/ism_{which}.f", sources=TB_SOURCES, defines=defines)


def run_top(which, test_file, testcase, seed=None, power_up_check=False, defines=None):
    # The closed-port check of the power-up reset runs only where a test asks for it
    plusargs = [] if power_up_check else ["+ism_tb_no_power_up_check"]
    image = build_top(which, defines)
    return run(image, str(Path(test_file).resolve()), testcase=testcase, seed=seed, plusargs=plusargs)
