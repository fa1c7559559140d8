# Queue flush through the register port

import cocotb
from cocotb.triggers import RisingEdge

from model.geometry import CELL_BYTES, NUM_CLASSES
from model.mmu import FLUSH_EFFECT_CYCLES

from .traffic import Background
from .admission import COUNTER_DELAY, check_idle_accounts, hold_ports, read_counter, register
from .review_env import ReviewScheduler

FLUSH_START = 1 << 31
FLUSH_BUSY = 1 << 0
FLUSH_REFUSED = 1 << 1
IRQ_FLUSH_DONE = 1 << 12

# o_irq follows a change of IRQ_STATUS within this many core cycles
IRQ_DELAY = 4


def flush_allowed(copies):
    """Cycles from the write of a flush of this many copies to the rise of o_irq on FLUSH_DONE: the time to take
    effect, the flush bound from then, and the interrupt delay."""
    return FLUSH_EFFECT_CYCLES + 4 * copies + 32 + IRQ_DELAY


def decode_status(word):
    return {
        "busy": bool(word & FLUSH_BUSY),
        "refused": bool(word & FLUSH_REFUSED),
        "queue": word >> 8 & 0x7F,
        "removed": word >> 16 & 0xFFFF,
    }


async def flush_status(env):
    return decode_status(await register(env, "FLUSH_STATUS"))


async def write_flush(env, queue, track=True):
    """Write FLUSH_CTRL.START for a queue and return the cycles before and after the write. The model is told of
    the flush unless track is clear, for a START that must be refused."""
    start = env.cycle()
    await register(env, "FLUSH_CTRL", value=FLUSH_START | (queue & 0x7F))
    written = env.cycle()
    if track:
        env.model.flush_write(queue, start, written)
    env.log.info("flush of queue %d written at cycle %d (access from cycle %d)", queue, written, start)
    return start, written


async def wait_flush(env, queue, limit=20_000):
    """Wait until FLUSH_STATUS shows the flush of a queue done, tell the model, and return the status."""
    # Until the flush takes effect the status can still show the previous one
    await env.cycles(FLUSH_EFFECT_CYCLES + 8)
    waited = 0
    while True:
        status = await flush_status(env)
        if not status["busy"]:
            break
        if waited > limit:
            env.fail(f"flush of queue {queue} still busy after {limit} cycles, status {status}")
        await env.cycles(32)
        waited += 32
    if status["queue"] != queue:
        env.fail(f"FLUSH_STATUS shows queue {status['queue']} after the flush of queue {queue}, status {status}")
    removed = env.model.flush_done(queue, status["removed"], env.cycle())
    env.log.info("flush of queue %d done by cycle %d: %d copies removed, %d of them known to the model", queue,
                 env.cycle(), status["removed"], len(removed))
    return status


async def flush(env, queue, limit=20_000):
    written = await write_flush(env, queue)
    status = await wait_flush(env, queue, limit)
    return written, status


async def check_flushed(env, expected):
    """Compare the FLUSHED counter of each queue with the copies removed, once the counters have caught up."""
    await env.cycles(COUNTER_DELAY)
    for queue, count in expected.items():
        value = await read_counter(env, "FLUSHED", queue)
        env.log.info("FLUSHED of queue %d: %d, expected %d", queue, value, count)
        if value != count:
            env.fail(f"FLUSHED of queue {queue} reads {value}, expected {count}")


async def check_irq(env, expected, what):
    status = await register(env, "IRQ_STATUS")
    env.log.info("IRQ_STATUS 0x%04x %s", status, what)
    if bool(status & IRQ_FLUSH_DONE) != expected:
        env.fail(f"FLUSH_DONE {'not ' if expected else ''}set in IRQ_STATUS 0x{status:04x} {what}")


def queue_nonempty(env, queue):
    value = env.top.o_q_nonempty.value
    return value.is_resolvable and bool(int(value) >> queue & 1)


async def fill_queue(env, queue, sources, count, length=CELL_BYTES, class_id=None):
    """Queue copies of short unicast frames on a held queue, spread over some ingress ports, and wait until
    they are all in."""
    geometry = env.geometry
    port, klass = divmod(queue, NUM_CLASSES)
    class_id = klass if class_id is None else class_id
    specs = []
    for number in range(count):
        src = sources[number % len(sources)]
        spec = env.forwarding.unicast(src, port, length, class_id=class_id)
        specs.append(spec)
        env.send(spec)
    await env.wait_for(env.sources_idle, 40 * count + 4000, f"{count} frames to queue {queue} sent")
    await env.cycles(200)
    env.log.info("queue %d (port %d of %d, class %d) holds %d copies from ports %s", queue, port,
                 geometry.num_ports, class_id, count, sorted(set(sources)))
    return specs


async def quiet_totals(env, limit=100_000):
    """Release every port, drain, and check that every page is free and every account reads zero."""
    hold_ports(env, [])
    env.set_backpressure(1.0)
    await env.drain(limit=limit)
    await check_idle_accounts(env)
    env.log.info("quiet at cycle %d: free_count %d of %d, every DEPTH, INGRESS_SHARED and SHARED_USE zero",
                 env.cycle(), env.free_count(), env.geometry.num_pages)


class QueueHoldScheduler(ReviewScheduler):
    """The holding scheduler, with single queues held as well as whole ports."""

    held_queues = frozenset()

    def _choose(self, port, cycle, nonempty):
        for queue in self.held_queues:
            nonempty &= ~(1 << queue)
        return super()._choose(port, cycle, nonempty)


def hold_queues(env, queues):
    """Keep requests off some queues, leaving the other queues of their ports granted."""
    scheduler = env.scheduler
    if not isinstance(scheduler, QueueHoldScheduler):
        scheduler.__class__ = QueueHoldScheduler
    scheduler.held_queues = frozenset(queues)


async def flush_timed(env, queue, limit=20_000):
    """Flush a queue and time it from the completed write to the rise of o_irq on FLUSH_DONE.

    Return the status and the cycles from the write, with only FLUSH_DONE enabled and cleared before.
    """
    await register(env, "IRQ_STATUS", value=IRQ_FLUSH_DONE)
    await register(env, "IRQ_ENABLE", value=IRQ_FLUSH_DONE)
    if env.dut.o_irq.value:
        env.fail("o_irq still high after FLUSH_DONE was cleared")
    _, written = await write_flush(env, queue)
    irq = env.dut.o_irq
    while not (irq.value.is_resolvable and int(irq.value)):
        await RisingEdge(env.dut.i_clk)
        if env.cycle() - written > limit:
            env.fail(f"no FLUSH_DONE within {limit} cycles of the flush of queue {queue}")
    done = env.cycle()
    status = await wait_flush(env, queue, limit)
    await register(env, "IRQ_ENABLE", value=0)
    await register(env, "IRQ_STATUS", value=IRQ_FLUSH_DONE)
    return status, done - written
