# Build sizes and field layouts

from dataclasses import dataclass

CELL_BYTES = 64
BEAT_BYTES = 8
BEATS_PER_CELL = CELL_BYTES // BEAT_BYTES
NUM_CLASSES = 8
STREAM_W = 12
LEN_W = 14
MAX_FRAME_LEN = (1 << LEN_W) - 1
INIT_CYCLES = 16
COMMIT_MARGIN = 512

LAST_KEEPS = tuple((1 << count) - 1 for count in range(1, BEAT_BYTES + 1))

# Link access kinds on the observation nets
LINK_KINDS = (
    "chain_write",
    "walk_read",
    "reclaim_read",
    "list_push",
    "list_pop",
    "null_write",
    "scrub_read",
    "scrub_write",
)
LINK_SCRUB_KINDS = ("scrub_read", "scrub_write")


@dataclass(frozen=True)
class Geometry:
    name: str
    num_ports: int
    num_banks: int
    pages_per_bank: int

    @property
    def num_queues(self):
        return self.num_ports * NUM_CLASSES

    @property
    def num_pages(self):
        return self.num_banks * self.pages_per_bank

    @property
    def rx_user_w(self):
        return self.num_ports + STREAM_W + 3 + 2 + 2

    @property
    def shared_size(self):
        return self.num_pages - COMMIT_MARGIN

    @property
    def released_gap(self):
        """Most cycles a released frame's pages are outside both the charges and U, from its last paying copy's
        charge return: the longest wait of a walker's finish at the frame state's readers' port, with the flush's own
        slots, plus the fixed path from the finish to U."""
        readers_wait = self.num_ports + 1 + (self.num_ports + 3) // 2
        return 1 + readers_wait + 4 + 3


LARGE = Geometry("large", 12, 16, 2048)
SMALL = Geometry("small", 6, 8, 1024)


def geometry_of(num_ports):
    for geometry in (LARGE, SMALL):
        if geometry.num_ports == num_ports:
            return geometry
    raise ValueError(f"no build with {num_ports} ports")


def cells_of(length):
    return (length + CELL_BYTES - 1) // CELL_BYTES


def queue_of(port, class_id):
    return port * NUM_CLASSES + class_id


# Ingress tuser, first field in the most significant bits
def pack_rx_user(port_map, stream, class_id, color, cut_through, error):
    return (port_map << 19) | (stream << 7) | (class_id << 4) | (color << 2) | (int(cut_through) << 1) | int(error)


@dataclass(frozen=True)
class RxUser:
    port_map: int
    stream: int
    class_id: int
    color: int
    cut_through: bool
    error: bool

    @classmethod
    def unpack(cls, value):
        return cls(
            port_map=value >> 19,
            stream=(value >> 7) & 0xFFF,
            class_id=(value >> 4) & 0x7,
            color=(value >> 2) & 0x3,
            cut_through=bool((value >> 1) & 1),
            error=bool(value & 1),
        )


def pack_tx_user(stream, class_id, abort):
    return (stream << 4) | (class_id << 1) | int(abort)


def unpack_tx_user(value):
    return (value >> 4) & 0xFFF, (value >> 1) & 0x7, bool(value & 1)
