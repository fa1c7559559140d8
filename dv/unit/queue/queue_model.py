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
            ("charged_cells", self.ports * self.cell_count_w), ("head", self.page_w), ("src_port", self.port_w), ("length", LEN_W), ("aborted", 1),
            ("ingress_cells", self.ports * self.cell_count_w), ("cut", self.ports),
            ("cut_cells", self.ports * self.cell_count_w),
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
