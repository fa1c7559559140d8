# Ingress reference model

from dataclasses import dataclass, field

BEAT_BYTES = 8
CELL_BYTES = 64
FIFO_CELLS = 4
LEN_MASK = (1 << 14) - 1
ALL_KEEP = (1 << BEAT_BYTES) - 1


@dataclass
class Beat:
    data: int
    keep: int
    last: bool
    user: int


@dataclass
class Cell:
    first: bool
    last: bool
    bad: bool
    bytes: int
    length: int
    user: int
    data: bytes = b""


@dataclass
class Result:
    """Outcome of one accepted beat."""

    error: int = 0
    cell: Cell | None = None


def contiguous(keep):
    return keep != 0 and (keep & (keep + 1)) == 0


def beats_of(payload, user, error_bit=0, user_width=31, rng=None, gap_at=None, last_keep=None):
    """Cut a payload into beats; error_bit goes on the last beat's tuser."""
    beats = []
    count = max(1, (len(payload) + BEAT_BYTES - 1) // BEAT_BYTES)
    for index in range(count):
        chunk = payload[index * BEAT_BYTES:(index + 1) * BEAT_BYTES]
        last = index == count - 1
        keep = (1 << len(chunk)) - 1 if last else ALL_KEEP
        data = int.from_bytes(chunk.ljust(BEAT_BYTES, b"\0"), "little")
        if rng is not None and len(chunk) < BEAT_BYTES:
            data |= rng.getrandbits(64) & ~((1 << (8 * len(chunk))) - 1)
        if gap_at == index:
            keep = ALL_KEEP & ~(1 << 3)
        if last and last_keep is not None:
            keep = last_keep
        beat_user = user if index == 0 else (rng.getrandbits(user_width) if rng else 0)
        beat_user &= ~1
        if last:
            beat_user |= error_bit
        beats.append(Beat(data, keep, last, beat_user))
    return beats


@dataclass
class IngressModel:
    """Cycle-level model of the ingress port as seen at its pins."""

    max_length: int
    fifo: list = field(default_factory=list)
    drop: bool = False
    cell_first: bool = True
    beat_index: int = 0
    length: int = 0
    user: int = 0
    data: bytearray = field(default_factory=bytearray)

    def ready(self, is_open=True):
        return is_open and (self.drop or len(self.fifo) < FIFO_CELLS)

    def accept(self, beat: Beat) -> Result:
        """Apply one accepted beat; returns the error pulse and any finished cell."""
        if self.drop:
            if beat.last:
                self.drop = False
            return Result()

        first_beat = self.cell_first and self.beat_index == 0
        if first_beat:
            self.user = beat.user
            self.length = 0
        beat_bytes = bin(beat.keep).count("1") if beat.last else BEAT_BYTES
        gap = not contiguous(beat.keep) if beat.last else beat.keep != ALL_KEEP
        frame_bytes = self.length + beat_bytes
        over = frame_bytes > self.max_length
        error = beat.last and bool(beat.user & 1)
        bad = gap or over or error
        self.length = frame_bytes & LEN_MASK
        self.data += beat.data.to_bytes(BEAT_BYTES, "little")

        result = Result(error=(int(error) << 2) | (int(over) << 1) | int(gap))
        if bad or beat.last or self.beat_index == 7:
            cell = Cell(
                first=self.cell_first,
                last=beat.last or bad,
                bad=bad,
                bytes=self.beat_index * BEAT_BYTES + beat_bytes,
                length=frame_bytes & LEN_MASK,
                user=self.user,
                data=bytes(self.data),
            )
            self.fifo.append(cell)
            result.cell = cell
            self.cell_first = cell.last
            self.drop = bad and not beat.last
            self.beat_index = 0
            self.data = bytearray()
        else:
            self.beat_index += 1
        return result

    def pop(self):
        return self.fifo.pop(0)
