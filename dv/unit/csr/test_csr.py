# Register file unit testbench runner

import sys
from pathlib import Path

import pytest

from sim import build as build_image, run as run_image

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE))
SOURCES = ["dv/unit/csr/waivers.vlt", "rtl/ism_pkg.sv", "rtl/ism_csr_pkg.sv", "rtl/ism_check_enable.sv",
           "rtl/ism_sync.sv", "rtl/ism_reset_sync.sv", "rtl/ism_csr_sum.sv", "rtl/ism_csr_apb.sv",
           "rtl/ism_csr_bridge.sv", "rtl/ism_csr_regs.sv", "rtl/ism_csr_settings.sv", "rtl/ism_csr.sv",
           "dv/unit/csr/ism_csr_tb.sv"]
DEFINES = {"large": {}, "small": {"ISM_BUILD_SMALL": 1}}

# The APB clock is slower than the core clock on the large build and faster on the small one
CLOCKS = {"large": (2352, 9870), "small": (2352, 1734)}
TESTS = ["reset_values", "address_decode", "access_types", "commit_refusals", "pending_commit", "interrupts",
         "counters", "port_counters_kept", "apb_reset_mid_access", "core_reset_mid_access"]


@pytest.mark.parametrize("testcase", TESTS)
@pytest.mark.parametrize("variant", ["large", "small"])
def test_csr(variant, testcase):
    clk_ps, pclk_ps = CLOCKS[variant]
    print(f"csr: running {testcase} on the {variant} build, clk {clk_ps} ps, pclk {pclk_ps} ps", flush=True)
    image = build_image("ism_csr_tb", sources=SOURCES, defines=DEFINES[variant], build_dir=f"build/csr_{variant}")
    env = {"CSR_BUILD": variant, "CSR_CLK_PS": str(clk_ps), "CSR_PCLK_PS": str(pclk_ps)}
    run_image(image, "csr_tests", testcase=testcase, extra_env=env)
    print(f"csr: {testcase} passed on the {variant} build", flush=True)
