# Counter predictions

from bisect import bisect_right
from dataclasses import dataclass, field

from .admission import DECISION_LAG, Verdict
from .geometry import CELL_BYTES

# A counter shows an event within this many core cycles
VISIBLE_CYCLES = 512

QUEUE_COUNTERS = ("ADMIT_FRAMES", "ADMIT_CELLS", "DROP_CELLS", "DROP_THRESHOLD", "DROP_INGRESS_LIMIT",
                  "DROP_BACKLOG", "DROP_RED", "DROP_COPY_POOL", "FLUSHED", "PEAK_DEPTH")
PORT_COUNTERS = ("RX_TKEEP_GAP", "RX_OVER_LENGTH", "RX_ERROR_BIT", "RX_NO_DESTINATION", "TX_ABORTED")
DROP_REASONS = {"threshold": "DROP_THRESHOLD", "ingress_limit": "DROP_INGRESS_LIMIT", "backlog": "DROP_BACKLOG",
                "red": "DROP_RED"}
CAUSES = {"tkeep_gap": "RX_TKEEP_GAP", "over_length": "RX_OVER_LENGTH", "error_bit": "RX_ERROR_BIT"}
PORT_COUNTER_MAX = 0xFFFFFFFF


@dataclass
class Range:
    low: int = 0
    high: int = 0

    def add(self, low, high=None):
        self.low += low
        self.high += low if high is None else high

    def holds(self, value):
        return self.low <= value <= self.high

    def __str__(self):
        return str(self.low) if self.low == self.high else f"{self.low} to {self.high}"


@dataclass
class QueuePrediction:
    counters: dict = field(default_factory=lambda: {name: Range() for name in QUEUE_COUNTERS})
    drops: Range = field(default_factory=Range)
    cells: Range = field(default_factory=Range)
    largest_copy: int = 0
    unsure_peak: bool = False


class CellSeries:
    """Events of one counter of one queue over time, for the bounds of a read that races the counter."""

    def __init__(self):
        self.sure_cycles = []
        self.any_cycles = []

    def add(self, cycle, sure):
        self.any_cycles.append(cycle)
        if sure:
            self.sure_cycles.append(cycle)

    def bounds(self, first, last):
        """Least count a read issued at first can return and the most one completed at last can."""
        low = bisect_right(self.sure_cycles, first - VISIBLE_CYCLES - DECISION_LAG)
        high = bisect_right(self.any_cycles, last)
        return low, high


class CounterModel:
    """Predicts the per-queue and per-port counters from the frames, decisions and deliveries of the model.

    The prediction covers the frames that ended since the last clear(). It is exact where every decision was sure,
    and where one was open it becomes a band that the egress frames narrow down. Call predict() once every copy
    has left and the model is idle.
    """

    def __init__(self, model):
        self.model = model
        self.geometry = model.geometry
        self.frames = []
        self.copies = {}
        self.series = {}
        self.events = {}
        self.held_queues = set()
        model.frame_listeners.append(self._frame_end)
        model.decision_listeners.append(self._decision)

    # Events from the model
    def _frame_end(self, frame):
        self.frames.append(frame)

    def _decision(self, copy, cell, verdict, cycle):
        self.copies.setdefault(id(copy), copy)
        self.events.setdefault(copy.queue, []).append((copy, cell, verdict))
        if verdict is not Verdict.REFUSE:
            self.series.setdefault((copy.queue, "ADMIT_CELLS"), CellSeries()).add(cycle, verdict is Verdict.ADMIT)
        if verdict is not Verdict.ADMIT:
            self.series.setdefault((copy.queue, "refused copies"), CellSeries()).add(cycle, verdict is Verdict.REFUSE)

    def clear(self):
        """Counters cleared while the block is quiet: later predictions start from zero."""
        self.frames = []
        self.copies = {}
        self.series = {}
        self.events = {}

    def hold(self, queues):
        """Queues that are not granted while frames arrive, so that their peak can be replayed from their
        decisions."""
        self.held_queues = set(queues)

    def bounds(self, queue, name, first, last):
        """Band of a read of ADMIT_CELLS, or of the refused copies of a queue, issued at first and done at last."""
        series = self.series.get((queue, name))
        return (0, 0) if series is None else series.bounds(first, last)

    # Predictions once idle
    def predict(self):
        geometry = self.geometry
        queues = [QueuePrediction() for _ in range(geometry.num_queues)]
        ports = [{name: Range() for name in PORT_COUNTERS} for _ in range(geometry.num_ports)]
        frames = {id(frame): frame for frame in self.frames}
        for copy in self.copies.values():
            frames.setdefault(id(copy.frame), copy.frame)
        by_frame = {}
        for copy in self.copies.values():
            by_frame.setdefault(id(copy.frame), []).append(copy)
        self.sent = {}
        for delivery in self.model.deliveries:
            self.sent.setdefault(id(delivery.copy), delivery)

        for key, frame in frames.items():
            if not frame.ended:
                raise AssertionError(f"frame {frame.number} from port {frame.src} has not ended, so its counters "
                                     "cannot be predicted")
            port = ports[frame.src]
            if frame.user.port_map == 0:
                port["RX_NO_DESTINATION"].add(1)
                continue
            if frame.bad_cell is not None:
                for cause in frame.causes:
                    port[CAUSES[cause]].add(1)
            for copy in by_frame.get(key, []):
                self._copy(queues[copy.queue], copy)

        for delivery in self.model.deliveries:
            if delivery.abort and id(delivery.copy) in self.copies:
                ports[delivery.copy.port]["TX_ABORTED"].add(1)
        for port in ports:
            for value in port.values():
                value.low = min(value.low, PORT_COUNTER_MAX)
                value.high = min(value.high, PORT_COUNTER_MAX)

        for number, queue in enumerate(queues):
            peak = self._replayed_peak(number) if number in self.held_queues and not queue.unsure_peak else None
            if peak is not None:
                queue.counters["PEAK_DEPTH"].add(peak)
            else:
                # Cells charged to a refused cut-through copy after its refusal count in DROP_CELLS, not ADMIT_CELLS
                highest = queue.counters["ADMIT_CELLS"].high + queue.counters["DROP_CELLS"].high
                queue.counters["PEAK_DEPTH"].add(queue.largest_copy, highest)
        return queues, ports

    def _replayed_peak(self, queue):
        """Peak of a queue that nothing left while its frames arrived, replayed from its decisions in order, or None
        where an open decision or a second source port leaves the order of charges and returns open."""
        events = self.events.get(queue, [])
        early_returns = any(verdict is Verdict.REFUSE and cell and not copy.frame.cut_through
                            for copy, cell, verdict in events)
        if early_returns and len({copy.frame.src for copy, _, _ in events}) > 1:
            return None
        # A refused cut-through copy is charged for its later cells without a decision, which no event shows
        if any(verdict is Verdict.REFUSE and cell and copy.frame.cut_through for copy, cell, verdict in events):
            return None
        depth = peak = 0
        for copy, cell, verdict in events:
            if verdict is Verdict.EITHER:
                return None
            if verdict is Verdict.ADMIT:
                depth += 1
                peak = max(peak, depth)
            elif not (copy.frame.cut_through and cell > 0):
                # A refused store-and-forward copy returns the cells it had at once
                depth -= cell
        return peak

    def _copy(self, queue, copy):
        frame = copy.frame
        counters = queue.counters
        cells = frame.cells_seen
        delivered = [self.sent[id(copy)]] if id(copy) in self.sent else []

        # Ingress errors: the cells before the bad cell were admitted, and the specification leaves open whether
        # the bad cell and the copy as a frame are counted
        if frame.bad_cell is not None and (copy.refused_cell is None or copy.refused_cell >= frame.bad_cell):
            first_open = frame.bad_cell if copy.open_cell is None else min(copy.open_cell, frame.bad_cell)
            counters["ADMIT_CELLS"].add(first_open, frame.bad_cell + 1)
            counters["ADMIT_FRAMES"].add(0, 1)
            counters["DROP_CELLS"].add(0, cells - first_open)
            queue.cells.add(first_open, cells)
            queue.unsure_peak = True
            if copy.open_cell is not None:
                queue.drops.add(0, 1)
                self._reasons(counters, copy, sure=False)
            return

        # Sent whole: every cell admitted
        if delivered and not delivered[0].abort:
            counters["ADMIT_FRAMES"].add(1)
            counters["ADMIT_CELLS"].add(cells)
            queue.cells.add(cells)
            queue.largest_copy = max(queue.largest_copy, cells)
            return

        # Cut short by admission: the cells sent were admitted, and the cell after them was refused
        if delivered:
            sent = delivered[0].length // CELL_BYTES
            self._refused(queue, copy, sent, sent, cells)
            return

        # Never sent: refused at a known cell, or at some cell from its first open decision on
        if copy.open_cell is None:
            self._refused(queue, copy, copy.refused_cell, copy.refused_cell, cells)
            return
        last = cells - 1 if copy.refused_cell is None else copy.refused_cell
        if frame.cut_through:
            last = copy.open_cell
        self._refused(queue, copy, copy.open_cell, last, cells)

    def _refused(self, queue, copy, first, last, cells):
        counters = queue.counters
        counters["ADMIT_CELLS"].add(first, last)
        counters["DROP_CELLS"].add(cells - last, cells - first)
        queue.cells.add(cells)
        queue.drops.add(1)
        if first != last:
            queue.unsure_peak = True
        self._reasons(counters, copy, sure=True)

    @staticmethod
    def _reasons(counters, copy, sure):
        # A sure refusal with one possible reason counts exactly, otherwise each possible reason may hold it
        reasons = set(copy.open_reasons)
        if copy.reason:
            reasons.add(copy.reason)
        if not reasons:
            raise AssertionError(f"refused copy with no reason: {copy.describe()}")
        only = len(reasons) == 1 and sure
        for reason in reasons:
            counters[DROP_REASONS[reason]].add(1 if only else 0, 1)

    # Comparison with the registers
    @staticmethod
    def compare_queue(number, prediction, values):
        """Mismatches of one queue's counters against its prediction."""
        wrong = []
        for name in QUEUE_COUNTERS:
            if not prediction.counters[name].holds(values[name]):
                wrong.append(f"queue {number} {name} reads {values[name]}, model {prediction.counters[name]}")
        drops = sum(values[name] for name in DROP_REASONS.values())
        if not prediction.drops.holds(drops):
            wrong.append(f"queue {number} refused copies over all reasons {drops}, model {prediction.drops}")
        cells = values["ADMIT_CELLS"] + values["DROP_CELLS"]
        if not prediction.cells.holds(cells):
            wrong.append(f"queue {number} ADMIT_CELLS plus DROP_CELLS {cells}, model {prediction.cells}")
        if values["PEAK_DEPTH"] > cells:
            wrong.append(f"queue {number} PEAK_DEPTH {values['PEAK_DEPTH']} above ADMIT_CELLS plus DROP_CELLS {cells}")
        return wrong

    @staticmethod
    def compare_port(number, prediction, values):
        return [f"port {number} {name} reads {values[name]}, model {prediction[name]}" for name in PORT_COUNTERS
                if not prediction[name].holds(values[name])]
