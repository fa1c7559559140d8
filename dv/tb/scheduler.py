# Scheduler stand-in: dequeue requests by class with gates and pacing

import random

from model.geometry import NUM_CLASSES

CLOCK_MHZ = 425
LINE_GBPS = 10
WIRE_OVERHEAD = 20

# Edges from the first edge that sees a new request to its earliest grant, because the block chooses the port a
# cycle ahead from registered requests
GRANT_LEAD = 2


def line_cycles(length):
    # Core cycles that a frame of this length takes on a 10 Gb/s line, preamble and gap included
    return (length + WIRE_OVERHEAD) * 8 * CLOCK_MHZ / (LINE_GBPS * 1000)


class Gates:
    """Gate timetable: each class opens in windows of [start, end) cycles, on every port at once."""

    def __init__(self, windows=None, always=()):
        self.windows = windows or {}
        self.always = set(always)

    def open(self, class_id, cycle):
        if class_id in self.always:
            return True
        return any(start <= cycle < end for start, end in self.windows.get(class_id, ()))


class Scheduler:
    """Drives i_deq_valid and i_deq_class, and reports every grant to the model and listeners."""

    def __init__(self, env, rng=None):
        self.env = env
        self.dut = env.dut
        self.ports = env.geometry.num_ports
        self.rng = rng or random.Random()
        self.enabled = False
        self.request_share = 1.0
        self.random_class_share = 0.0
        self.gates = Gates(always=range(NUM_CLASSES))
        self.pace = False
        self.idle_only = False
        self.max_outstanding = 2
        self.listeners = []
        self.grant_count = 0
        self.valid = 0
        self.classes = [0] * self.ports
        self.next_allowed = [0] * self.ports
        self.bound_due = {}
        env.tx_listeners.append(self._sent)

    def reset(self):
        self.next_allowed = [0] * self.ports
        self.bound_due = {}

    def _sent(self, delivery):
        # Pace the port from the length sent once a bound frame has left
        due = self.bound_due.pop(id(delivery.grant), None)
        if due is not None:
            self.next_allowed[delivery.copy.port] = due + line_cycles(delivery.length)

    def _choose(self, port, cycle, nonempty):
        # Raise a paced request early enough that its earliest grant falls on the due cycle
        if cycle + GRANT_LEAD < self.next_allowed[port]:
            return None
        outstanding = len(self.env.model.grants[port])
        if outstanding >= self.max_outstanding or (self.idle_only and outstanding):
            return None
        if self.rng.random() >= self.request_share:
            return None
        if self.random_class_share and self.rng.random() < self.random_class_share:
            return self.rng.randrange(NUM_CLASSES)

        # Highest open class that shows a frame, asked for early enough to be granted as its gate opens
        for class_id in reversed(range(NUM_CLASSES)):
            gate = self.gates.open(class_id, cycle) or self.gates.open(class_id, cycle + GRANT_LEAD)
            if nonempty >> (port * NUM_CLASSES + class_id) & 1 and gate:
                return class_id
        return None

    def export_field(self, value, queue, width, cycle):
        """Return one queue's field of an export vector, failing on an unknown bit."""
        bits = str(value)
        top = len(bits) - queue * width
        field = bits[top - width:top]
        if any(bit not in "01" for bit in field):
            self.env.fail(f"cycle {cycle}: export of queue {queue} unknown at a grant ({field})")
        return int(field, 2)

    async def run(self):
        dut = self.dut
        while True:
            await self.env.edge
            cycle = self.env.cycle()
            ready = dut.o_deq_ready.value
            nonempty = dut.o_q_nonempty.value

            # Take unknown outputs before the first open edge as closed ports
            if self.env.known(cycle, o_deq_ready=ready, o_q_nonempty=nonempty):
                ready = int(ready)
                nonempty = int(nonempty)
            else:
                ready = 0
                nonempty = 0
            granted = self.valid & ready

            # Grants of this edge
            if granted:
                if granted & (granted - 1):
                    self.env.fail(f"cycle {cycle}: more than one grant in a cycle (0x{granted:x})")
                port = granted.bit_length() - 1
                class_id = self.classes[port]
                queue = port * NUM_CLASSES + class_id
                if not nonempty >> queue & 1:
                    self.env.fail(f"cycle {cycle}: grant on port {port} class {class_id} with o_q_nonempty low")

                # Read the granted queue's export alone, since an empty queue's export is don't care
                length = self.export_field(dut.o_q_head_length.value, queue, 14, cycle)
                bound = bool(self.export_field(dut.o_q_head_bound.value, queue, 1, cycle))
                grant = self.env.model.grant(port, class_id, length, bound, cycle)
                self.grant_count += 1
                if self.pace:
                    # Carry the fraction of a cycle when the grant came on time, so the average is the line rate
                    due = self.next_allowed[port]
                    base = due if cycle < due + 1 else cycle
                    self.next_allowed[port] = base + line_cycles(length)

                    # A bound grant exports the port's maximum length, so the port waits until the frame has left
                    if bound:
                        self.next_allowed[port] = float("inf")
                        self.bound_due[id(grant)] = base
                for listener in self.listeners:
                    listener(grant)

            # Requests for the next edge
            valid = 0
            classes = list(self.classes)
            if self.enabled:
                for port in range(self.ports):
                    choice = self._choose(port, cycle + 1, nonempty)
                    if choice is not None:
                        valid |= 1 << port
                        classes[port] = choice
            if valid != self.valid:
                dut.i_deq_valid.value = valid
                self.valid = valid
            if classes != self.classes:
                dut.i_deq_class.value = sum(value << (3 * port) for port, value in enumerate(classes))
                self.classes = classes
