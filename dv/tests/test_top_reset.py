# Core and APB resets in mid-traffic, and the power-up state

import sys
from pathlib import Path

import cocotb
import pytest
from cocotb.triggers import ClockCycles, FallingEdge, RisingEdge, Timer

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

from model.geometry import CELL_BYTES  # noqa: E402
from tb.admission import check_idle_accounts, register  # noqa: E402
from tb.bench import run_top  # noqa: E402
from tb.env import CLOCK_PS, TopEnv  # noqa: E402
from tb.traffic import GREEN, YELLOW  # noqa: E402

EARLIEST_EDGE = 19
LATEST_EDGE = 20
UNMAPPED = 0x0030


def random_traffic(env, frames):
    rng = env.rng
    ports = env.geometry.num_ports
    for _ in range(frames):
        src = rng.randrange(ports)
        env.send(env.forwarding.frame(src, env.forwarding.random_map(0.3), rng.randint(1, 2500),
                                      class_id=rng.randrange(8), color=rng.choice([GREEN, YELLOW]),
                                      cut_through=rng.random() < 0.3, noise=True))


async def resets_in_traffic(dut, lengths):
    env = TopEnv(dut, watchdog=400_000)
    await env.start()
    ports = env.geometry.num_ports
    rng = env.rng
    env.scheduler.enabled = True
    env.scheduler.request_share = 0.6
    env.set_backpressure(0.7)

    for round_number, length in enumerate(lengths):
        # Reset while frames are arriving, queued and leaving
        random_traffic(env, 8 * ports)
        await env.cycles(rng.randint(300, 1500))
        env.log.info("round %d: core reset of %d cycles with the stream peers", round_number, length)
        await FallingEdge(dut.i_clk)
        env.assert_core_reset()
        for source in env.sources:
            source.clear()
        await ClockCycles(dut.i_clk, length)

        # A frame waits on every port for the first open cycle
        for port in range(ports):
            env.send(env.forwarding.frame(port, env.forwarding.random_map(0.3), rng.randint(1, 300),
                                          class_id=rng.randrange(8)))
        await env.release_core()
        await env.cycles(4)
        edges = {port: env.edge_after_release(cycle) for port, cycle in env.first_beat.items()}
        env.log.info("first beat per port at edge %s after the release", edges)
        assert sorted(edges) == list(range(ports)), f"ports without a beat after the reset: {edges}"
        assert all(EARLIEST_EDGE <= edge <= LATEST_EDGE for edge in edges.values()), edges
        await env.drain(limit=200_000)


@cocotb.test()
async def core_reset_mid_traffic(dut):
    await resets_in_traffic(dut, [8, 3, 5, 16])


@cocotb.test()
async def core_reset_short_pulse(dut):
    await resets_in_traffic(dut, [2, 1, 1, 2])


def releasing_traffic(env, frames):
    """Short frames, half of them multicast, so that copies end and frames are released in most cycles."""
    rng = env.rng
    forwarding = env.forwarding
    ports = env.geometry.num_ports
    for _ in range(frames):
        src = rng.randrange(ports)
        port_map = forwarding.random_map(0.5)
        env.send(forwarding.frame(src, port_map, rng.randint(1, 10 * CELL_BYTES), class_id=rng.randrange(8),
                                  color=GREEN, cut_through=rng.random() < 0.3))


async def pulse_core_reset(env, length):
    """Drop i_rst_n for a number of cycles from a falling edge, or for 0 cycles for a pulse between two rising
    edges, and wait until the ports open."""
    dut = env.dut
    if length:
        await FallingEdge(dut.i_clk)
    else:
        await RisingEdge(dut.i_clk)
        await Timer(CLOCK_PS // 6, unit="ps")
    env.assert_core_reset()
    for source in env.sources:
        source.clear()
    if length:
        await ClockCycles(dut.i_clk, length)
        await env.release_core()
        return

    # Release between edges. The synchronizer can add a cycle when the input moves away from the edge.
    await Timer(CLOCK_PS // 3, unit="ps")
    await env.release_core(on_falling_edge=False, extra_closed_edges=1)


@cocotb.test()
async def core_reset_releasing_frames(dut):
    env = TopEnv(dut, watchdog=400_000)
    await env.start()
    ports = env.geometry.num_ports
    pages = env.geometry.num_pages
    rng = env.rng
    env.scheduler.enabled = True

    for length in [0, 2, 3, 4, 5, 6, 7, 0]:
        # Reset while copies end and their frames are released
        releasing_traffic(env, 12 * ports)
        await env.cycles(rng.randint(200, 700))
        pulse = "a pulse shorter than a cycle" if length == 0 else f"{length} cycles"
        env.log.info("core reset of %s at cycle %d with %d frames delivered", pulse, env.cycle(),
                     env.model.stats.get("delivered", 0))
        await pulse_core_reset(env, length)

        # The first register accesses after the initialization find every account at zero
        free = await register(env, "FREE_PAGES")
        uncharged = await register(env, "UNCHARGED_PAGES") & 0xFFFF
        shared = await register(env, "SHARED_USE") & 0xFFFF
        reserved = await register(env, "RESERVED_USE") & 0xFFFF
        env.log.info("after the reset: FREE_PAGES %d, UNCHARGED_PAGES %d, SHARED_USE %d, RESERVED_USE %d", free,
                     uncharged, shared, reserved)
        assert (free, uncharged, shared, reserved) == (pages, 0, 0, 0), "accounts not cleared by the reset"

    # Traffic after the last reset is checked by the model, and every account returns to zero
    releasing_traffic(env, 8 * ports)
    await env.drain(limit=200_000)
    await check_idle_accounts(env)
    env.log.info("traffic after the resets drained: %s", env.model.stats)


@cocotb.test()
async def apb_reset_mid_traffic(dut):
    env = TopEnv(dut, watchdog=300_000)
    await env.start()
    rng = env.rng
    env.scheduler.enabled = True

    # The datapath runs on while the APB side is reset, and the interrupt stays as it was
    random_traffic(env, 10 * env.geometry.num_ports)
    irq_before = int(dut.o_irq.value)
    for _ in range(3):
        await env.cycles(rng.randint(100, 800))
        await env.apb_reset(rng.randint(1, 6))
        assert int(dut.o_irq.value) == irq_before
        await ClockCycles(dut.i_pclk, 4)
        await env.apb.read(UNMAPPED, error_expected=True)
    await env.drain(limit=200_000)


@cocotb.test()
async def apb_access_after_reset(dut):
    env = TopEnv(dut, watchdog=100_000)
    await env.start()

    # Setup phase in the first i_pclk cycle after i_presetn rises
    env.apb.timeout_max = 64
    await FallingEdge(dut.i_pclk)
    dut.i_presetn.value = 0
    await ClockCycles(dut.i_pclk, 3)
    await FallingEdge(dut.i_pclk)
    dut.i_presetn.value = 1
    env.apb.read_nowait(UNMAPPED, error_expected=True)
    await RisingEdge(dut.i_pclk)
    await env.apb.wait()
    env.log.info("access right after the APB reset completed")


@cocotb.test()
async def power_up_state(dut):
    env = TopEnv(dut, watchdog=200_000)
    await env.start()

    # Start state is random, and the checker watches the ports from the first edge of reset
    env.scheduler.enabled = True
    random_traffic(env, 4 * env.geometry.num_ports)
    await env.drain(limit=100_000)


@pytest.mark.parametrize("which", ["small"])
def test_top_core_reset(which):
    run_top(which, __file__, "core_reset_mid_traffic")


@pytest.mark.parametrize("which", ["small"])
def test_top_core_reset_short_pulse(which):
    run_top(which, __file__, "core_reset_short_pulse")


@pytest.mark.parametrize("which", ["small"])
def test_top_core_reset_releasing_frames(which):
    run_top(which, __file__, "core_reset_releasing_frames")


@pytest.mark.parametrize("which", ["small"])
def test_top_apb_reset(which):
    run_top(which, __file__, "apb_reset_mid_traffic")


@pytest.mark.parametrize("which", ["small"])
def test_top_apb_access_after_reset(which):
    run_top(which, __file__, "apb_access_after_reset")


@pytest.mark.parametrize("which", ["small"])
@pytest.mark.parametrize("seed", [1, 2, 3])
def test_top_power_up_state(which, seed):
    run_top(which, __file__, "power_up_state", seed=seed, power_up_check=True)
