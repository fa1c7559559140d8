# Sizes, struct layouts and helpers shared by the queue testbenches

import os

SIZES = {
    "large": dict(ports=12, classes=8, banks=16, pages_per_bank=2048),
    "small": dict(ports=6, classes=8, banks=8, pages_per_bank=1024),
    "formal": dict(ports=2, classes=2, banks=4, pages_per_bank=8),
}

LEN_W = 14
STREAM_W = 12
MAX_FRAME_LEN = (1 << LEN_W) - 1
CELL_BYTES = 64


def clog2(value):
    return (value - 1).bit_length()


def cells_of(length):
    return (length + CELL_BYTES - 1) // CELL_BYTES


class Layout:
    """A packed struct, fields listed from the most significant end."""

    def __init__(self, fields):
        self.fields = fields
        self.width = sum(width for _, width in fields)

    def pack(self, **values):
        word = 0
        for name, width in self.fields:
            value = int(values.get(name, 0))
            assert 0 <= value < (1 << width), f"{name}={value} does not fit {width} bits"
            word = (word << width) | value
        return word

    def unpack(self, word):
        values = {}
        for name, width in reversed(self.fields):
            values[name] = word & ((1 << width) - 1)
            word >>= width
        return values


class Geometry:
    """Widths and layouts of one build size."""

    def __init__(self, variant=None):
        variant = variant or os.environ.get("QUEUE_SIZE", "small")
        size = SIZES[variant]
        self.variant = variant
        self.ports = size["ports"]
        self.classes = size["classes"]
        self.banks = size["banks"]
        self.pages = size["banks"] * size["pages_per_bank"]
        self.queues = self.ports * self.classes
        self.port_w = clog2(self.ports)
        self.class_w = clog2(self.classes)
        self.page_w = clog2(self.banks) + clog2(size["pages_per_bank"])
        self.refcount_w = clog2(self.ports + 2)
        self.cell_count_w = clog2(cells_of(MAX_FRAME_LEN) + 1)
        self.frame = Layout([
            ("head", self.page_w), ("length", LEN_W), ("stream", STREAM_W),
            ("class_id", self.class_w), ("color", 2), ("src_port", self.port_w),
            ("port_map", self.ports), ("cut_through", 1), ("epoch", 1),
            ("ingress_cells", self.ports * self.cell_count_w),
        ])
        self.copy = Layout([
            ("head", self.page_w), ("length", LEN_W), ("stream", STREAM_W),
            ("src_port", self.port_w), ("cut_through", 1), ("shared", 1), ("aborted", 1), ("cut", 1),
            ("charged_cells", self.cell_count_w), ("ingress_cells", self.cell_count_w),
        ])
        self.walk = Layout([("copy", self.copy.width), ("class_id", self.class_w), ("scheduled", 1), ("bound", 1)])
        self.writer_end = Layout([
            ("uncharged_pages", self.cell_count_w), ("charged_cells", self.ports * self.cell_count_w), ("head", self.page_w), ("src_port", self.port_w), ("length", LEN_W), ("aborted", 1),
            ("ingress_cells", self.ports * self.cell_count_w), ("cut", self.ports),
            ("cut_cells", self.ports * self.cell_count_w),
        ])
        self.writer_state = Layout([
            ("active", 1), ("head", self.page_w), ("committed", self.cell_count_w), ("last_placed", 1), ("cut", self.ports),
            ("cut_cells", self.ports * self.cell_count_w), ("cut_ingress_cells", self.ports * self.cell_count_w),
        ])
        self.release = Layout([("head", self.page_w), ("cells", self.cell_count_w), ("head_only", 1)])
        self.queue_w = clog2(self.queues)
        self.charge = Layout([
            ("queue_id", self.queue_w), ("src_port", self.port_w), ("cells", self.cell_count_w),
            ("ingress_cells", self.cell_count_w),
        ])

    def queue_of(self, port, class_id):
        return port * self.classes + class_id

    def settings(self, class_scheduled, port_max_length, backlog_mark):
        word = class_scheduled
        for port in reversed(range(self.ports)):
            word = (word << LEN_W) | port_max_length[port]
        word = (word << (3 * self.ports)) | sum(4 << (3 * port) for port in range(self.ports))
        word = (word << 8) | backlog_mark
        word = (word << 8) | 8
        word = (word << 16) | 64
        return word


def field(word, index, width):
    """Element index of a packed array of width-bit elements."""
    return (word >> (index * width)) & ((1 << width) - 1)


def join(values, width):
    """Pack a list into a packed array, element 0 at the least significant end."""
    word = 0
    for value in reversed(values):
        word = (word << width) | value
    return word


class FrameStateModel:
    """The frame state as its ports and parts are specified, one cycle at a time.

    A frame keeps the copies still referencing it (target minus ended), its writer's reference and the lone flag
    of the last copy ended. Each port selects an operation in cycle c0 and decides in c0 + 2, and its release or
    lone answer shows in c0 + 3. The readers' port ends several copies of one frame in one operation when their
    requests wait together. A decision sees every decision of earlier cycles. The writer port also sees the
    readers' port's decision of its own cycle; the readers' port and the grant port see no decision of their own
    cycle."""

    def __init__(self, ports):
        self.ports = ports
        self.requesters = ports + 2
        self.flush_index = ports
        self.drop_index = ports + 1
        self.last = self.requesters - 1
        self.writer_last_end = False
        self.frames = {}
        self.pending = {}
        self.released = []

    # Selection

    def pick_reader(self, requests, flush_first):
        """Index of the readers' request taken this cycle: the flush in its own slot, else round robin."""
        if flush_first and requests[self.flush_index]:
            return self.flush_index
        for step in range(1, self.requesters + 1):
            index = (self.last + step) % self.requesters
            if requests[index]:
                self.last = index
                return index
        return None

    def joined(self, pick, requests):
        """Requests taken with the chosen one: every other waiting end of a copy of the same frame, except a
        finish that cuts its copy, which goes alone, and the flush, which never joins. Each request is None or
        (head, kind, cut) with kind finish, flush, drop or direct."""
        taken = {pick}
        head, kind, cut = requests[pick]
        if kind == "direct" or (kind == "finish" and cut):
            return taken
        for index, request in enumerate(requests):
            if request is None or index == pick:
                continue
            other_head, other_kind, other_cut = request
            if other_head == head and (other_kind == "drop" or (other_kind == "finish" and not other_cut)):
                taken.add(index)
        return taken

    def init_ready(self, writer_valid):
        """An init may fire unless a writer end waits and the init went last."""
        return not writer_valid or self.writer_last_end

    def writer_taken(self, init_fired, writer_valid):
        if init_fired:
            self.writer_last_end = False
        elif writer_valid:
            self.writer_last_end = True

    def schedule(self, cycle, port, op):
        """Record an operation selected in this cycle, to be decided two cycles later."""
        self.pending.setdefault(cycle + 2, []).append((port, op))

    # Decisions

    def decide(self, cycle):
        """Apply the decisions of this cycle and return the releases and lone answers that show next cycle."""
        ops = self.pending.pop(cycle, [])
        order = {"grant": 0, "readers": 1, "writer": 2}
        releases = [None, None]
        answers = []
        for port, op in sorted(ops, key=lambda item: order[item[0]]):
            if port == "grant":
                head, walker, cut = op
                frame = self.frames[head]
                answers.append((walker, int(frame["left"] == 1 and not cut)))
            elif port == "readers":
                kind, head, lone, count = op
                if kind == "direct":
                    releases[0] = (head, 0)
                    continue
                frame = self.frames[head]
                assert frame["left"] >= count, f"cycle {cycle}: {count} copies of the frame at {head} ended, " \
                                               f"{frame['left']} left"
                frame["left"] -= count
                frame["lone"] = lone
                if frame["left"] == 0 and not frame["writing"]:
                    releases[0] = (head, frame["lone"])
                    self.retire(head)
            else:
                kind, head, copies, writing = op
                if kind == "init":
                    assert head not in self.frames, f"cycle {cycle}: init of the live frame at {head}"
                    assert copies > 0
                    self.frames[head] = dict(left=copies, writing=writing, lone=0)
                    continue
                frame = self.frames[head]
                assert frame["writing"], f"cycle {cycle}: second writer end of the frame at {head}"
                frame["writing"] = 0
                if frame["left"] == 0:
                    releases[1] = (head, frame["lone"])
                    self.retire(head)
        return releases, answers

    def retire(self, head):
        del self.frames[head]
        self.released.append(head)
