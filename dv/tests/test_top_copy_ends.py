# Copies that end while their cut-through writer is still active

import sys
from pathlib import Path

import cocotb
import pytest

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

from model import queue_of  # noqa: E402
from model.geometry import CELL_BYTES  # noqa: E402
from tb.admission import check_accounts, hold_ports, register  # noqa: E402
from tb.bench import run_top  # noqa: E402
from tb.flush import check_flushed, flush, quiet_totals  # noqa: E402
from tb.review_env import ReviewEnv  # noqa: E402

# Cells that admission may still decide for a removed copy, six cycles at one cell a cycle, and the cells
# already between admission and page allocation
CELLS_AFTER_CUT = 6 + 4


@cocotb.test()
async def writer_stops_without_copies(dut):
    """A flush removes the only copy of a cut-through frame. The writer stores no page after the cut, takes the
    rest of the frame and drops it, and every account and page comes back once reclaim is done."""
    env = ReviewEnv(dut, watchdog=500_000)
    await env.start()
    ports = env.geometry.num_ports
    env.scheduler.enabled = True
    src = 0
    cells = 120
    flushed_counts = {}

    for round_number, class_id in enumerate((3, 2)):
        dest = (src + 1 + round_number) % ports
        queue = queue_of(dest, class_id)
        env.log.info("round %d: cut-through frame of %d cells from port %d, only copy on queue %d", round_number,
                     cells, src, queue)
        hold_ports(env, [dest])
        env.set_ingress_gaps(0.3, [src])
        spec = env.forwarding.frame(src, 1 << dest, cells * CELL_BYTES - 9, class_id=class_id, cut_through=True)
        env.send(spec)
        await env.wait_for(lambda: env.model.rx[src] is not None and env.model.rx[src].cells_seen >= 12, 20_000,
                           "first cells written", step=8)
        frame = env.model.rx[src]
        if not frame.cut_through:
            env.fail(f"frame of stream 0x{spec.stream:03x} not taken as cut-through")

        # Remove the copy and count the pages allocated from then on
        allocs = env.pages.events["allocs"]
        await flush(env, queue)
        flushed_counts[queue] = flushed_counts.get(queue, 0) + 1
        if env.model.rx[src] is not frame:
            env.fail("the writer finished before the flush was done, so the case was not reached")
        at_flush = frame.cells_seen
        await env.wait_for(lambda: env.model.rx[src] is None, 60_000, "rest of the frame taken", step=16)
        late = env.pages.events["allocs"] - allocs
        env.log.info("flush done with %d of %d cells in, %d pages allocated after the flush was written", at_flush,
                     cells, late)
        if late > CELLS_AFTER_CUT:
            env.fail(f"{late} pages allocated after the only copy was removed, at most {CELLS_AFTER_CUT} expected")

        # Accounts match the model once the writer has ended
        await check_accounts(env, queues=[queue])
        depth = await register(env, "DEPTH", queue)
        if depth:
            env.fail(f"DEPTH of queue {queue} reads {depth} after the writer ended")
        hold_ports(env, [])
        env.set_ingress_gaps(1.0, [src])
        await quiet_totals(env)
        free = env.free_count()
        if free != env.geometry.num_pages:
            env.fail(f"{env.geometry.num_pages - free} pages still allocated after the round")
        uncharged = await register(env, "UNCHARGED_PAGES")
        if uncharged:
            env.fail(f"UNCHARGED_PAGES reads {uncharged} with every page free")
        env.report_pages(f"round {round_number}")

    await check_flushed(env, flushed_counts)
    env.log.info("writer stop: %s", env.model.stats)


@pytest.mark.parametrize("which", ["small"])
def test_top_writer_stops_without_copies(which):
    run_top(which, __file__, "writer_stops_without_copies")
