# Queue export checker

import cocotb

from model.geometry import NUM_CLASSES

# Cycles after a grant in which the export can still describe the granted frame
LOAD_CYCLES = 5
LENGTH_W = 14


class ExportChecker:
    """Samples the export of every queue at every edge and compares it with the frames that leave the queue.

    The export of a queue at an edge describes its head, the frame that the next grant takes, and for
    LOAD_CYCLES edges after a grant either the granted frame or the next one. With the bound flag low, the
    length must be exactly that frame's length. With the flag high, that frame must be no longer than the
    export. Frame lengths are known only once a frame has left, so each stretch of one export value is
    checked when the frames it can describe have been sent. Flushes are not followed, so a test that flushes
    a queue must not use this checker. With bound_only set, only values with the bound flag high are checked.
    """

    def __init__(self, env, bound_only=False):
        self.env = env
        self.bound_only = bound_only
        self.dut = env.dut
        queues = env.geometry.num_queues
        self.queues = queues
        self.grant_count = [0] * queues
        self.last_grant = [None] * queues
        self.index_of = {}
        self.lengths = [dict() for _ in range(queues)]
        self.runs = [[] for _ in range(queues)]
        self.open_run = [None] * queues
        self.checked = 0
        self.violations = []
        self.running = True
        env.tx_listeners.append(self._sent)
        cocotb.start_soon(self._sample())

    def stop(self):
        self.running = False

    async def _sample(self):
        dut = self.dut
        width_mask = (1 << LENGTH_W) - 1
        class_mask = (1 << 3) - 1
        while self.running:
            await self.env.edge
            cycle = self.env.cycle()
            nonempty = dut.o_q_nonempty.value
            valid = dut.i_deq_valid.value
            ready = dut.o_deq_ready.value
            if not (self.env.ports_open(cycle) and nonempty.is_resolvable and valid.is_resolvable
                    and ready.is_resolvable):
                continue
            nonempty = int(nonempty)
            granted = int(valid) & int(ready)

            # Record the stretch of each shown export
            if nonempty:
                lengths = int(dut.o_q_head_length.value)
                bounds = int(dut.o_q_head_bound.value)
                for queue in range(self.queues):
                    if nonempty >> queue & 1:
                        self._record(queue, cycle, lengths >> (LENGTH_W * queue) & width_mask,
                                     bool(bounds >> queue & 1))
                    else:
                        self.open_run[queue] = None
            else:
                self.open_run = [None] * self.queues

            # Count the grant of this edge
            if granted:
                classes = int(dut.i_deq_class.value)
                port = granted.bit_length() - 1
                queue = port * NUM_CLASSES + (classes >> (3 * port) & class_mask)
                self.index_of[(queue, cycle)] = self.grant_count[queue]
                self.grant_count[queue] += 1
                self.last_grant[queue] = cycle
                self.open_run[queue] = None

    def _record(self, queue, cycle, length, bound):
        index = self.grant_count[queue]
        last = self.last_grant[queue]
        # Allow one edge more than the load, because the value sampled at the edge after the grant is that of the
        # cycle in which the grant is registered, and the five cycles of the load follow it
        window = last is not None and cycle - last <= LOAD_CYCLES + 1
        key = (index, window, length, bound)
        run = self.open_run[queue]
        if run is not None and run["key"] == key and run["last"] == cycle - 1:
            run["last"] = cycle
            return
        run = {"key": key, "first": cycle, "last": cycle}
        self.open_run[queue] = run
        self.runs[queue].append(run)

    def _sent(self, delivery):
        grant = delivery.grant
        queue = grant.port * NUM_CLASSES + grant.class_id
        index = self.index_of.pop((queue, grant.cycle), None)
        if index is None:
            self._violation(f"queue {queue}: frame sent for a grant at cycle {grant.cycle} that the checker did "
                            "not see")
            return
        self.lengths[queue][index] = delivery.length
        self._resolve(queue)

    def _resolve(self, queue):
        sent = self.lengths[queue]
        remaining = []
        for run in self.runs[queue]:
            index, window, length, bound = run["key"]
            candidates = [index - 1, index] if window else [index]
            if any(candidate not in sent for candidate in candidates):
                remaining.append(run)
                continue
            frames = [sent[candidate] for candidate in candidates]
            if self.bound_only and not bound:
                continue
            fits = any(length >= frame for frame in frames) if bound else length in frames
            self.checked += 1
            if not fits:
                shown = "bound" if bound else "exact length"
                described = " or ".join(f"frame {candidate} of {sent[candidate]} bytes" for candidate in candidates)
                self._violation(f"queue {queue}: export shows {shown} {length} at cycles {run['first']} to "
                                f"{run['last']}, but it can describe only {described}")
        self.runs[queue] = remaining

    def _violation(self, message):
        self.violations.append(message)
        self.env.log.error("exports: %s", message)

    def finish(self):
        """Fail on any export that was wrong, and on any that describes a frame that never left."""
        self.stop()
        unresolved = [(queue, run) for queue in range(self.queues) for run in self.runs[queue]]
        for queue, run in unresolved[:4]:
            self._violation(f"queue {queue}: export {run['key'][2]} bound {int(run['key'][3])} at cycles "
                            f"{run['first']} to {run['last']} describes a frame that never left")
        self.env.log.info("exports: %d stretches of export values checked, %d wrong or unresolved", self.checked,
                          len(self.violations))
        if self.violations:
            self.env.fail(f"{len(self.violations)} export errors, first: {self.violations[0]}")
