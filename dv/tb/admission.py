# Admission settings and accounts through the register port

from model import ClassProfile
from model.geometry import NUM_CLASSES

from .regs import Registers
from .review_env import ReviewScheduler

APPLY = 1 << 0
CANCEL = 1 << 1
BUSY = 1 << 0
PENDING = 1 << 1
REFUSED = 1 << 2
COUNTER_DELAY = 512


def registers(env):
    layer = getattr(env, "registers", None)
    if layer is None:
        layer = env.registers = Registers(env)
    return layer


async def register(env, name, index=0, value=None, error=False):
    """Read a register, or write it when a value is given, and return the word read. With error set, the access
    must end with PSLVERR, and without it, it must not."""
    layer = registers(env)
    if value is None:
        response = await layer.read(name, index)
    else:
        response = await layer.write(name, value, index)
    if response.error != error:
        access = "read" if value is None else f"write of 0x{value:08x} to"
        env.fail(f"{access} {name}[{index}] ended {'with' if response.error else 'without'} PSLVERR")
    return value if value is not None else response.data


async def read_counter(env, name, index=0):
    return await registers(env).read_counter(name, index)


def encode_profile(profile):
    return (int(profile.scheduled) | int(profile.overflow) << 1 | (profile.green_shift & 0xF) << 4
            | (profile.yellow_shift & 0xF) << 8)


def settings_with(env, reservations=None, shared_size=None, ingress_limit=None, profiles=None, backlog_mark=None):
    """The model's active settings with some of them changed, for apply_settings."""
    settings = env.model.settings.copy()
    for queue, reserved in (reservations or {}).items():
        settings.reservation[queue] = reserved
    for port, limit in (ingress_limit or {}).items():
        settings.ingress_limit[port] = limit
    for class_id, profile in (profiles or {}).items():
        settings.profiles[class_id] = profile
    if shared_size is not None:
        settings.shared_size = shared_size
    if backlog_mark is not None:
        settings.backlog_mark = backlog_mark
    return settings


async def write_shadow(env, settings):
    # Write only the shadow settings that differ from the active ones
    active = env.model.settings
    geometry = env.geometry
    for class_id in range(NUM_CLASSES):
        if settings.profiles[class_id] != active.profiles[class_id]:
            await register(env, "CLASS_PROFILE", class_id, encode_profile(settings.profiles[class_id]))
    if settings.shared_size != active.shared_size:
        await register(env, "SHARED_SIZE", value=settings.shared_size)
    if settings.backlog_mark != active.backlog_mark:
        await register(env, "ENQUEUE_BACKLOG", value=settings.backlog_mark)
    for port in range(geometry.num_ports):
        if settings.ingress_limit[port] != active.ingress_limit[port]:
            await register(env, "INGRESS_LIMIT", port, settings.ingress_limit[port])
    for queue in range(geometry.num_queues):
        if settings.reservation[queue] != active.reservation[queue]:
            await register(env, "RESERVATION", queue, settings.reservation[queue])


async def apply_settings(env, settings, wait=True, limit=20_000):
    """Write the shadow settings, commit them, and tell the model. Return COMMIT_STATUS after the check."""
    refusals = settings.refusals(env.geometry)
    if refusals:
        env.fail(f"test settings would be refused: {refusals}")
    await write_shadow(env, settings)
    applied = (await register(env, "COMMIT_STATUS")) >> 16
    await register(env, "COMMIT", value=APPLY)
    env.model.commit(settings, env.cycle())
    env.log.info("commit at cycle %d: shared size %d, reservations %d in all, ingress limits %s", env.cycle(),
                 settings.shared_size, sum(settings.reservation), sorted(set(settings.ingress_limit)))

    # Wait for the check, then for the commit to apply unless it is left pending
    status = await register(env, "COMMIT_STATUS")
    start = env.cycle()
    while status & BUSY:
        if env.cycle() - start > limit:
            env.fail(f"commit check still busy after {limit} cycles, COMMIT_STATUS 0x{status:08x}")
        status = await register(env, "COMMIT_STATUS")
    waited = 0
    if status & REFUSED:
        env.fail(f"commit refused, COMMIT_STATUS 0x{status:08x}")
    while wait and (status >> 16) == applied:
        if waited > limit:
            env.fail(f"commit not applied within {limit} cycles, COMMIT_STATUS 0x{status:08x}")
        await env.cycles(64)
        waited += 64
        status = await register(env, "COMMIT_STATUS")
    if (status >> 16) != applied:
        env.model.commit_applied(env.cycle())
        env.log.info("commit applied by cycle %d", env.cycle())
    return status


async def wait_applied(env, before, limit):
    """Wait until COMMIT_STATUS.APPLIED has moved past a count, and tell the model."""
    waited = 0
    while True:
        status = await register(env, "COMMIT_STATUS")
        if (status >> 16) != before:
            env.model.commit_applied(env.cycle())
            return status
        if waited > limit:
            env.fail(f"pending commit not applied within {limit} cycles, COMMIT_STATUS 0x{status:08x}")
        await env.cycles(64)
        waited += 64


def scheduled_profiles(overflow=True):
    return {class_id: ClassProfile(scheduled=True, overflow=overflow) for class_id in (6, 7)}


async def check_accounts(env, queues=None, quiet=True):
    """Compare SHARED_USE, RESERVED_USE, UNCHARGED_PAGES, DEPTH and INGRESS_SHARED with the model's bands.

    The model's band of a queue is exact where no decision was open. When quiet is set, the traffic has stopped and
    the counters have had time to show it.
    """
    model = env.model
    geometry = env.geometry
    if quiet:
        await env.cycles(COUNTER_DELAY)
    mismatches = []
    queues = range(geometry.num_queues) if queues is None else queues
    for queue in queues:
        depth = await register(env, "DEPTH", queue)
        band = model.depth(queue)
        if not band.low <= depth <= band.high:
            mismatches.append(f"DEPTH of queue {queue} {depth}, model {band.low} to {band.high}")
    for port in range(geometry.num_ports):
        shared = await register(env, "INGRESS_SHARED", port)
        band = model.ingress_shared(port)
        if not band.low <= shared <= band.high:
            mismatches.append(f"INGRESS_SHARED of port {port} {shared}, model {band.low} to {band.high}")
    reserved = await register(env, "RESERVED_USE") & 0xFFFF
    band = model.reserved_use()
    if not band.low <= reserved <= band.high:
        mismatches.append(f"RESERVED_USE {reserved}, model {band.low} to {band.high}")
    uncharged = await register(env, "UNCHARGED_PAGES") & 0xFFFF
    shared = await register(env, "SHARED_USE") & 0xFFFF
    allocated = env.allocated_pages()
    accounts = model.accounts
    low = max(0, allocated - accounts.pages_high - accounts.late_pages(env.cycle()))
    high = allocated - accounts.pages_low
    if not low <= uncharged <= high:
        mismatches.append(f"UNCHARGED_PAGES {uncharged}, model {low} to {high} of {allocated} allocated")
    band = accounts.shared_use(model.settings.reservation, env.cycle())
    if not band.low <= shared <= band.high:
        mismatches.append(f"SHARED_USE {shared}, model {band.low} to {band.high}")
    env.log.info("accounts at cycle %d: SHARED_USE %d, RESERVED_USE %d, UNCHARGED_PAGES %d, %d allocated pages",
                 env.cycle(), shared, reserved, uncharged, allocated)
    if mismatches:
        env.fail("accounts differ from the model: " + "; ".join(mismatches[:8]))
    return shared, reserved, uncharged


async def check_idle_accounts(env):
    """Every account reads zero once the traffic has drained."""
    env.model.check_idle()
    await check_accounts(env)


def hold_ports(env, ports):
    """Stop requests on some egress ports, or on none when the list is empty."""
    scheduler = env.scheduler
    if not isinstance(scheduler, ReviewScheduler):
        scheduler.__class__ = ReviewScheduler
    scheduler.hold(ports)
    env.model.hold(ports)


def refused(env, reason=None, color=None):
    return [copy for copy in env.model.refused
            if (reason is None or copy.reason == reason) and (color is None or copy.frame.user.color == color)]
