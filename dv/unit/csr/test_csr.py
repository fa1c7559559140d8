# Register file unit testbench runner

import sys
from pathlib import Path

import pytest

from sim import build as build_image, run as run_image

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE))
SOURCES = ["dv/unit/csr/waivers.vlt", "rtl/ism_pkg.sv", "rtl/ism_csr_pkg.sv", "rtl/ism_check_enable.sv",
           "rtl/ism_look_back.sv",
           "rtl/ism_sync.sv", "rtl/ism_reset_sync.sv", "rtl/ism_csr_sum.sv", "rtl/ism_csr_apb.sv",
           "rtl/ism_csr_bridge.sv", "rtl/ism_csr_regs.sv", "rtl/ism_csr_settings.sv", "rtl/ism_csr_events.sv",
           "rtl/ism_csr.sv",
           "dv/unit/csr/ism_csr_tb.sv"]
DEFINES = {"large": {}, "small": {"ISM_BUILD_SMALL": 1}}

# The APB clock is slower than the core clock on the large build and faster on the small one
CLOCKS = {"large": (2352, 9870), "small": (2352, 1734)}
TESTS = ["reset_values", "address_decode", "access_types", "commit_refusals", "pending_commit", "pending_reservation_move",
         "interrupts",
         "counters", "port_counters_kept", "apb_reset_mid_access", "apb_reset_at_launch", "core_reset_mid_access",
         "sweep_auto"]

# Back-to-back accesses with pclk at 1/4, 1/2, 1, 2 and 4 times clk. Each period is moved by about 1 %
# toward the middle of the range, and kept even, so that the clock edges slide past each other during the run.
RATIO_CLK_PS = 2400
RATIO_PCLK_PS = {"1/4": 9506, "1/2": 4754, "1": 2376, "2": 1212, "4": 606}


@pytest.mark.parametrize("testcase", TESTS)
@pytest.mark.parametrize("variant", ["large", "small"])
def test_csr(variant, testcase):
    clk_ps, pclk_ps = CLOCKS[variant]
    print(f"csr: running {testcase} on the {variant} build, clk {clk_ps} ps, pclk {pclk_ps} ps", flush=True)
    image = build_image("ism_csr_tb", sources=SOURCES, defines=DEFINES[variant], build_dir=f"build/csr_{variant}")
    env = {"CSR_BUILD": variant, "CSR_CLK_PS": str(clk_ps), "CSR_PCLK_PS": str(pclk_ps)}
    run_image(image, "csr_tests", testcase=testcase, extra_env=env)
    print(f"csr: {testcase} passed on the {variant} build", flush=True)


@pytest.mark.parametrize("ratio", list(RATIO_PCLK_PS))
@pytest.mark.parametrize("variant", ["large", "small"])
def test_csr_back_to_back(variant, ratio):
    clk_ps, pclk_ps = RATIO_CLK_PS, RATIO_PCLK_PS[ratio]
    print(f"csr: back-to-back waits on the {variant} build, pclk at {ratio} of clk ({pclk_ps} ps)", flush=True)
    image = build_image("ism_csr_tb", sources=SOURCES, defines=DEFINES[variant], build_dir=f"build/csr_{variant}")
    env = {"CSR_BUILD": variant, "CSR_CLK_PS": str(clk_ps), "CSR_PCLK_PS": str(pclk_ps)}
    run_dir = image.directory / "runs" / f"back_to_back_waits-{ratio.replace('/', '_')}"
    run_image(image, "csr_tests", testcase="back_to_back_waits", extra_env=env, test_dir=run_dir)
    for line in (run_dir / "sim.log").read_text().splitlines():
        if "worst wait" in line:
            print("csr:", line.split("back to back:")[-1].strip(), flush=True)
    print(f"csr: back-to-back waits passed at {ratio} on the {variant} build", flush=True)
