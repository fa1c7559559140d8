# Frame-state accesses and operations

import cocotb

from model.geometry import LEN_W, NUM_CLASSES, STREAM_W

# Memory copies of the frame state, bit 0 first on the access nets
ACCESS_COPIES = ("W-writer", "W-readers", "W-grant", "R-readers", "R-writer", "R-grant")
ACCESS_PATH = ("u_queue", "u_frame_state")
ACCESS_LIMIT = 1

OPERATIONS = ("shared grants", "finishes", "writer ends", "shared enqueues", "flush removals")


def shared_frame(frame):
    """A frame whose copies go through the frame state: multicast, or cut-through."""
    return frame.cut_through or len(frame.copies) > 1


class FrameStateMonitor:
    """Counts frame-state accesses per memory copy in a window of cycles, and the frame-state operations that the
    traffic offers in it."""

    def __init__(self, env):
        self.env = env
        self.top = env.top
        self.ports = env.geometry.num_ports
        self.nets, self.missing = self._find_nets()
        self.counting = False
        self.start_cycle = None
        self.end_cycle = None
        self.cycles = 0
        self.reads = [0] * len(ACCESS_COPIES)
        self.writes = [0] * len(ACCESS_COPIES)
        self.worst_reads = [0] * len(ACCESS_COPIES)
        self.worst_writes = [0] * len(ACCESS_COPIES)
        self.peak_reads = 0
        self.peak_writes = 0
        self.unknown = []
        self.walks = 0
        self.flagged_walks = 0
        self.request_cycles = 0
        self.grant_cycles = 0
        self.waiting_ports = 0
        self.outstanding = 0
        self.frames = []
        self.flush_removals = []
        env.model.frame_listeners.append(self._frame_end)
        if self.missing:
            env.log.error("frame state: %s, so its accesses cannot be counted", self.missing)
        cocotb.start_soon(self._run())

    def _find_nets(self):
        handle = self.top
        where = "ism_top"
        for name in ACCESS_PATH:
            try:
                handle = getattr(handle, name)
            except AttributeError:
                return None, f"no {name} under {where}"
            where += "." + name
        nets = []
        for name in ("access_read", "access_write"):
            try:
                net = getattr(handle, name)
            except AttributeError:
                return None, f"no {name} in {where}"
            if len(net) != len(ACCESS_COPIES):
                return None, f"{where}.{name} is {len(net)} bits wide, expected {len(ACCESS_COPIES)}"
            nets.append(net)
        return tuple(nets), None

    def _flags_offset(self, walk_width):
        # Find the flags below the source port counting from the top, because the walk can be wider than the
        # specification's table, with the extra bits further down
        geometry = self.env.geometry
        page_w = (geometry.num_banks - 1).bit_length() + (geometry.pages_per_bank - 1).bit_length()
        port_w = (geometry.num_ports - 1).bit_length()
        return walk_width - page_w - LEN_W - STREAM_W - port_w - 2

    # Window
    def start(self):
        self.start_cycle = self.env.cycle()
        self.counting = True

    def stop(self):
        self.end_cycle = self.env.cycle()
        self.counting = False

    def in_window(self, cycle):
        return self.start_cycle <= cycle < self.end_cycle

    def _frame_end(self, frame):
        self.frames.append((frame, self.env.model.now))

    def flush_removed(self, cycle, removed):
        self.flush_removals.append((cycle, removed))

    async def _run(self):
        top = self.top
        dut = self.env.dut
        model = self.env.model
        edge = self.env.edge
        classes = NUM_CLASSES
        class_mask = (1 << classes) - 1
        walk_width = len(top.walk) // self.ports
        flags = 3 << self._flags_offset(walk_width)
        copies = len(ACCESS_COPIES)
        while True:
            await edge
            if not self.counting:
                continue
            self.cycles += 1

            # Cycles with a request held, and those with a grant
            requests = dut.i_deq_valid.value
            if requests.is_resolvable and int(requests):
                self.request_cycles += 1
                ready = dut.o_deq_ready.value
                if ready.is_resolvable and int(requests) & int(ready):
                    self.grant_cycles += 1

            # Ports with a copy to send, and grants not yet sent
            nonempty = top.o_q_nonempty.value
            if nonempty.is_resolvable:
                nonempty = int(nonempty)
                self.waiting_ports += sum(1 for port in range(self.ports) if nonempty >> (classes * port) & class_mask)
            self.outstanding += sum(len(grants) for grants in model.grants)

            # Walks of copies flagged cut-through or shared
            valid = top.walk_valid.value
            if valid.is_resolvable and int(valid):
                valid = int(valid)
                walk = int(top.walk.value)
                for port in range(self.ports):
                    if valid >> port & 1:
                        self.walks += 1
                        if walk >> (walk_width * port) & flags:
                            self.flagged_walks += 1

            # Accesses per memory copy
            if self.nets is None:
                continue
            read = self.nets[0].value
            write = self.nets[1].value
            if not (read.is_resolvable and write.is_resolvable):
                if len(self.unknown) < 8:
                    self.unknown.append((self.env.cycle(), str(read), str(write)))
                continue
            read = int(read)
            write = int(write)
            if read or write:
                for bit in range(copies):
                    if read >> bit & 1:
                        self.reads[bit] += 1
                        self.worst_reads[bit] = 1
                    if write >> bit & 1:
                        self.writes[bit] += 1
                        self.worst_writes[bit] = 1
                self.peak_reads = max(self.peak_reads, read.bit_count())
                self.peak_writes = max(self.peak_writes, write.bit_count())

    # Results
    def operations(self):
        """Frame-state operations that the traffic offered in the window, by kind, from the ingress and egress
        streams and the flush status."""
        counts = dict.fromkeys(OPERATIONS, 0)
        for frame, end in self.frames:
            if not frame.copies or not shared_frame(frame):
                continue
            if frame.cut_through and self.in_window(end):
                counts["writer ends"] += 1
            enqueued = frame.start_cycle if frame.cut_through else end
            if self.in_window(enqueued):
                counts["shared enqueues"] += 1
        for delivery in self.env.model.deliveries:
            if not shared_frame(delivery.copy.frame):
                continue
            counts["shared grants"] += self.in_window(delivery.grant.cycle)
            counts["finishes"] += self.in_window(delivery.last_cycle)
        counts["flush removals"] = sum(removed for cycle, removed in self.flush_removals if self.in_window(cycle))
        return counts

    def operations_per_frame(self):
        """Frame-state operations per stored frame over the whole run."""
        frames = [frame for frame, _ in self.frames if frame.copies]
        shared = [frame for frame in frames if shared_frame(frame)]
        writer_ends = sum(1 for frame in shared if frame.cut_through)
        copies = sum(1 for delivery in self.env.model.deliveries if shared_frame(delivery.copy.frame))
        removed = sum(removed for _, removed in self.flush_removals)
        return (len(shared) + writer_ends + 2 * copies + removed) / len(frames)

    def report(self, frames_per_cycle):
        """Log the operations offered and the accesses per copy, and return the failures found. The frame rate
        is the one that the sources offer at line rate."""
        log = self.env.log
        cycles = self.end_cycle - self.start_cycle
        counts = self.operations()
        total = sum(counts.values())
        log.info("frame-state operations at line rate %.3f a cycle (%.3f frames a cycle, %.2f operations a frame)",
                 frames_per_cycle * self.operations_per_frame(), frames_per_cycle, self.operations_per_frame())
        log.info("frame-state operations taken over %d cycles: %.3f a cycle (%s)", cycles, total / cycles,
                 ", ".join(f"{name} {count / cycles:.3f}" for name, count in counts.items()))
        log.info("walks in the window %d, flagged cut-through or shared %d", self.walks, self.flagged_walks)
        log.info("cycles with a request held %d, with a grant %d, ports showing a queued copy %.2f and grants not "
                 "yet sent %.2f on average", self.request_cycles, self.grant_cycles, self.waiting_ports / self.cycles,
                 self.outstanding / self.cycles)
        if self.missing:
            return [f"frame-state accesses not counted: {self.missing}"]

        failures = []
        for name, reads, writes, worst_read, worst_write in zip(ACCESS_COPIES, self.reads, self.writes,
                                                                 self.worst_reads, self.worst_writes):
            log.info("frame-state copy %-9s reads %.3f and writes %.3f a cycle on average, worst %d and %d in a "
                     "cycle (limit %d each)", name, reads / self.cycles, writes / self.cycles, worst_read,
                     worst_write, ACCESS_LIMIT)
            if worst_read > ACCESS_LIMIT or worst_write > ACCESS_LIMIT:
                failures.append(f"frame-state copy {name}: {worst_read} reads and {worst_write} writes in a cycle")
        log.info("frame-state accesses over all copies: %.3f reads and %.3f writes a cycle, at most %d reads and "
                 "%d writes in one cycle", sum(self.reads) / self.cycles, sum(self.writes) / self.cycles,
                 self.peak_reads, self.peak_writes)
        if self.unknown:
            failures.append(f"frame-state access nets unknown at cycles {self.unknown}")
        return failures
