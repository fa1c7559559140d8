# Counter reads and clears through the register port

import cocotb
from cocotb.triggers import First

from model.counters import PORT_COUNTERS, QUEUE_COUNTERS, VISIBLE_CYCLES, CounterModel

from .admission import registers


async def read_queue(env, queue):
    layer = registers(env)
    values = {}
    for name in QUEUE_COUNTERS:
        values[name] = await layer.read_counter(name, queue)
    values["DEPTH"] = await layer.read_counter("DEPTH", queue)
    return values


async def read_port(env, port):
    layer = registers(env)
    values = {}
    for name in PORT_COUNTERS + ("INGRESS_SHARED",):
        values[name] = await layer.read_counter(name, port)
    return values


async def check_counters(env, counters, label, peaks=None, quiet=True, queues=None):
    """Read the per-queue counters of every queue, or of the queues given, and every per-port counter once the
    traffic has been quiet for long enough, and compare each with the counter model and the model's accounts.
    Return the values read."""
    model = env.model
    geometry = env.geometry
    if quiet:
        await env.cycles(VISIBLE_CYCLES)
    predicted, ports = counters.predict()
    for queue, depth in (peaks or {}).items():
        predicted[queue].counters["PEAK_DEPTH"].low = predicted[queue].counters["PEAK_DEPTH"].high = depth
    queues = range(geometry.num_queues) if queues is None else queues
    wrong = []
    read = {"queues": [], "ports": []}
    env.log.info("%s: reading the counters of %d queues and %d ports at cycle %d", label, len(queues),
                 geometry.num_ports, env.cycle())
    for queue in queues:
        values = await read_queue(env, queue)
        read["queues"].append(values)
        wrong += CounterModel.compare_queue(queue, predicted[queue], values)
        band = model.depth(queue)
        if not band.low <= values["DEPTH"] <= band.high:
            wrong.append(f"queue {queue} DEPTH reads {values['DEPTH']}, model {band.low} to {band.high}")
    for port in range(geometry.num_ports):
        values = await read_port(env, port)
        read["ports"].append(values)
        wrong += CounterModel.compare_port(port, ports[port], values)
        band = model.ingress_shared(port)
        if not band.low <= values["INGRESS_SHARED"] <= band.high:
            wrong.append(f"port {port} INGRESS_SHARED reads {values['INGRESS_SHARED']}, model {band.low} to "
                         f"{band.high}")

    # Totals for the log
    totals = {name: sum(values[name] for values in read["queues"]) for name in QUEUE_COUNTERS}
    port_totals = {name: sum(values[name] for values in read["ports"]) for name in PORT_COUNTERS}
    env.log.info("%s: queue totals %s", label, totals)
    env.log.info("%s: port totals %s", label, port_totals)
    open_queues = sum(1 for queue in queues
                      if any(value.low != value.high for value in predicted[queue].counters.values()))
    env.log.info("%s: %d queues predicted as a band, %d mismatches", label, open_queues, len(wrong))
    if wrong:
        env.fail(f"{label}: counters differ from the model: " + "; ".join(wrong[:12]))
    return read, predicted, ports


async def clear_counters(env, counters):
    """Clear every per-queue and per-port counter with a write to its low word, while the block is quiet."""
    layer = registers(env)
    geometry = env.geometry
    for queue in range(geometry.num_queues):
        for name in QUEUE_COUNTERS:
            response = await layer.write(name, 0, queue)
            if response.error:
                env.fail(f"clear of {name}[{queue}] ended with PSLVERR")
    for port in range(geometry.num_ports):
        for name in PORT_COUNTERS:
            response = await layer.write(name, 0xFFFFFFFF, port)
            if response.error:
                env.fail(f"clear of {name}[{port}] ended with PSLVERR")
    counters.clear()
    env.log.info("counters of every queue and port cleared at cycle %d", env.cycle())


BANK_STATES = ("CYCLES_ACTIVE", "CYCLES_LIGHT_SLEEP", "CYCLES_OFF", "CYCLES_WAKING")


class Residency:
    """Cycles each bank spends shut down, waking and awake, as bank_awake and bank_waking show them.

    Light sleep has no observation net, so the awake cycles stand for CYCLES_ACTIVE and CYCLES_LIGHT_SLEEP
    together. The nets are followed on their changes from a given cycle until stop().
    """

    def __init__(self, env, start_cycle=None):
        self.env = env
        self.banks = env.geometry.num_banks
        self.first = None
        self.last = None
        self.changes = []
        self.running = True
        cocotb.start_soon(self._run(env.cycle() if start_cycle is None else start_cycle))

    def _sample(self):
        top = self.env.top
        state = (int(top.bank_awake.value), int(top.bank_waking.value))
        if not self.changes or self.changes[-1][1:] != state:
            self.changes.append((self.env.cycle(), *state))

    async def _run(self, start_cycle):
        env = self.env
        top = env.top
        await env.cycles(start_cycle - env.cycle())
        self.first = env.cycle()
        self._sample()

        # Wake on a change only, because a power state lasts thousands of cycles
        while self.running:
            await First(top.bank_awake.value_change, top.bank_waking.value_change)
            self._sample()

    def stop(self):
        self.running = False
        self.last = self.env.cycle()

    def cycles(self, bank, kind, upto):
        """Cycles up to and including upto in which the bank was off, waking or awake (not waking)."""
        if self.first is None or upto < self.first:
            raise AssertionError(f"residency asked from cycle {upto}, followed only from {self.first}")
        last = self.env.cycle() if self.last is None else self.last
        if upto > last:
            raise AssertionError(f"residency asked up to cycle {upto}, followed only to {last}")
        bit = 1 << bank
        total = 0
        for number, (cycle, awake, waking) in enumerate(self.changes):
            if cycle > upto:
                break
            end = self.changes[number + 1][0] if number + 1 < len(self.changes) else upto + 1
            span = min(end, upto + 1) - cycle
            if kind == "off":
                hit = not awake & bit
            elif kind == "waking":
                hit = bool(waking & bit)
            else:
                hit = bool(awake & bit) and not waking & bit
            total += span if hit else 0
        return total

    def transitions(self):
        return len(self.changes) - 1


async def read_bank_counters(env):
    """Every per-bank counter with the cycles at which its read was issued and completed."""
    layer = registers(env)
    reads = {}
    for bank in range(env.geometry.num_banks):
        for name in BANK_STATES:
            issued = env.cycle()
            value = await layer.read_counter(name, bank)
            reads[(bank, name)] = (value, issued, env.cycle())
    return reads


def residency_mismatches(residency, start, end):
    """Compare the change of every bank counter between two sets of reads with the observed cycles.

    A read returns the count of some cycle from VISIBLE_CYCLES before its issue to its completion, which gives
    each change its band. CYCLES_ACTIVE and CYCLES_LIGHT_SLEEP are compared as one sum over both their reads.
    """
    wrong = []
    lines = []
    for bank in range(residency.banks):
        def band(kind, names):
            first_issue = min(start[(bank, name)][1] for name in names)
            first_done = max(start[(bank, name)][2] for name in names)
            last_issue = min(end[(bank, name)][1] for name in names)
            last_done = max(end[(bank, name)][2] for name in names)
            low = residency.cycles(bank, kind, last_issue - VISIBLE_CYCLES) - residency.cycles(bank, kind, first_done)
            high = residency.cycles(bank, kind, last_done) - residency.cycles(bank, kind, first_issue - VISIBLE_CYCLES)
            return max(0, low), high

        groups = (("awake", ("CYCLES_ACTIVE", "CYCLES_LIGHT_SLEEP")), ("off", ("CYCLES_OFF",)),
                  ("waking", ("CYCLES_WAKING",)))
        shown = []
        for kind, names in groups:
            change = sum(end[(bank, name)][0] - start[(bank, name)][0] for name in names)
            low, high = band(kind, names)
            shown.append(f"{kind} {change} ({low} to {high})")
            if not low <= change <= high:
                wrong.append(f"bank {bank}: {' + '.join(names)} moved by {change}, observed {kind} cycles give "
                             f"{low} to {high}")
        light = end[(bank, "CYCLES_LIGHT_SLEEP")][0] - start[(bank, "CYCLES_LIGHT_SLEEP")][0]
        if light < 0:
            wrong.append(f"bank {bank}: CYCLES_LIGHT_SLEEP went back by {-light}")
        lines.append(f"bank {bank}: {', '.join(shown)}, light sleep {light}")
    return wrong, lines
