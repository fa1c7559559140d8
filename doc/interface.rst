Insch-MMU interface specification
=================================

Insch-MMU is the packet buffer of a time-sensitive Ethernet switch. Frames
arrive on one 64-bit AXI4-Stream port per switch port, are cut into cells of
64 bytes and stored one cell per page in a shared buffer of SRAM banks. Each
frame is placed as a copy on the egress queue of each destination port, and
an external time-aware scheduler asks for frames queue by queue. The block
sends each granted frame out of the destination port's egress stream, returns
its pages when the last copy is done, and keeps scheduled traffic in reserved
pools while best effort shares the rest by dynamic threshold. Software sees the
block through an APB4 register file.

Everything in this specification is seen at the ports of ``ism_top``, at its
registers, or at the observation points listed near the end, and you can build
the reference model and the top-level tests from it without the RTL. Where the
RTL and this text disagree, this text decides.

Builds
------

Two builds ship. They are the same RTL with different sizes, and the widths
in this document follows from the table below. A third, formal build (2 ports,
2 classes, 4 banks of 8 pages) exists only for the proofs and has no test
at the top level.

======================== ============== =============
Parameter                Large build    Small build
======================== ============== =============
``NUM_PORTS``            12             6
``NUM_CLASSES``          8              8
``NUM_QUEUES``           96             48
``NUM_BANKS``            16             8
``PAGES_PER_BANK``       2048           1024
``NUM_PAGES``            32,768         8,192
Buffer size              2 MiB          512 KiB
Page ID width            15             13
Port number width        4              3
Queue number width       7              6
Free page count width    16             14
``RX_USER_W``            31             25
``TX_USER_W``            16             16
======================== ============== =============

The small build is selected with the define ``ISM_BUILD_SMALL``. Without a
define you get the large build.

The data and link macros need ``LIGHT_SLEEP_WAKE`` cycles after light sleep
ends before they take an access. It is 1 unless you build with the define
``ISM_LIGHT_SLEEP_WAKE`` set to the cycles that your macros need, 1 or more,
and it applies to either build.

A page ID is ``{bank, index}``, with the bank number in the upper bits and the
index within the bank (11 bits in the large build, 10 in the small) in the
lower bits. Queue ``q`` serves egress port ``q / NUM_CLASSES`` and class
``q % NUM_CLASSES``, so queue number = port × ``NUM_CLASSES`` + class.

Fixed constants that tests need:

=========================== ======== =========================================
Constant                    Value    Meaning
=========================== ======== =========================================
Cell and page size          64 B     One cell occupies exactly one page
Maximum frame length        16,383 B Largest value of a port's maximum length
Maximum cells per frame     256      Cells of a 16,383-byte frame
Stream ID width             12       Carried through, not interpreted
``INIT_CYCLES``             16       Post-reset initialization, core cycles
``BANK_READ_LATENCY``       5        Data bank read, cycles from grant to data
``LINK_READ_LATENCY``       2        Link memory read, cycles from grant to data
``LIGHT_SLEEP_WAKE``        1        Cycles after light sleep ends in which a
                                     data or link macro takes no access
Commit margin               512      Pages kept free of pools by the commit check
=========================== ======== =========================================

Ports
-----

Packed arrays of ports are flattened with element ``i`` in bits
``[i*W +: W]``, where ``W`` is the element width. Port ``p`` of the ingress
data, for example, is ``i_rx_tdata[64*p +: 64]``, and the head length of queue
``q`` is ``o_q_head_length[14*q +: 14]``. All ports except the APB group
belong to the core clock ``i_clk``.

Clocks, resets and interrupt
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

============== ====== ====== ====== =============================================
Port           Dir    Large  Small  Description
============== ====== ====== ====== =============================================
``i_clk``      in     1      1      Core clock, 425 MHz nominal
``i_rst_n``    in     1      1      Core reset, active low, any timing
``i_pclk``     in     1      1      APB clock, asynchronous to ``i_clk``
``i_presetn``  in     1      1      APB reset, active low, any timing
``o_irq``      out    1      1      Interrupt, level, core domain
============== ====== ====== ====== =============================================

Ingress streams
~~~~~~~~~~~~~~~

=============== ====== ====== ====== ==========================================
Port            Dir    Large  Small  Description
=============== ====== ====== ====== ==========================================
``i_rx_tvalid`` in     12     6      One bit per port
``o_rx_tready`` out    12     6      One bit per port
``i_rx_tdata``  in     768    384    64 bits per port, byte 0 in bits [7:0]
``i_rx_tkeep``  in     96     48     8 bits per port, bit ``i`` for byte ``i``
``i_rx_tlast``  in     12     6      Last beat of a frame
``i_rx_tuser``  in     372    150    ``RX_USER_W`` bits per port
=============== ====== ====== ====== ==========================================

Egress streams
~~~~~~~~~~~~~~

=============== ====== ====== ====== ==========================================
Port            Dir    Large  Small  Description
=============== ====== ====== ====== ==========================================
``o_tx_tvalid`` out    12     6      One bit per port
``i_tx_tready`` in     12     6      One bit per port
``o_tx_tdata``  out    768    384    64 bits per port
``o_tx_tkeep``  out    96     48     8 bits per port
``o_tx_tlast``  out    12     6      Last beat of a frame
``o_tx_tuser``  out    192    96     ``TX_USER_W`` (16) bits per port
=============== ====== ====== ====== ==========================================

Scheduler
~~~~~~~~~

==================== ====== ====== ====== =====================================
Port                 Dir    Large  Small  Description
==================== ====== ====== ====== =====================================
``i_deq_valid``      in     12     6      Dequeue request, one per egress port
``i_deq_class``      in     36     18     3-bit class of each port's request
``o_deq_ready``      out    12     6      Grant when high with ``i_deq_valid``
``o_q_nonempty``     out    96     48     Queue holds a frame, one per queue
``o_q_head_length``  out    1344   672    14-bit head frame length per queue
``o_q_head_bound``   out    96     48     Head frame is still being written
==================== ====== ====== ====== =====================================

Registers
~~~~~~~~~

=============== ====== ====== =================================================
Port            Dir    Width  Description
=============== ====== ====== =================================================
``i_psel``      in     1      APB4 select
``i_penable``   in     1      APB4 enable
``i_pwrite``    in     1      APB4 write
``i_paddr``     in     16     Byte address
``i_pwdata``    in     32     Write data
``i_pstrb``     in     4      Write strobes, one per byte lane
``i_pprot``     in     3      Protection type, ignored
``o_prdata``    out    32     Read data
``o_pready``    out    1      Transfer done
``o_pslverr``   out    1      Transfer failed
=============== ====== ====== =================================================

Ingress stream
--------------

Each ingress port is an AXI4-Stream slave. A beat is taken at a rising edge of
``i_clk`` when ``i_rx_tvalid`` and ``o_rx_tready`` are both high, and a frame
is the beats up to and including the one with ``i_rx_tlast``. The first beat
after a core reset, and the first beat after each ``tlast``, starts a frame.

The byte order is little-endian within a beat. Byte ``k`` of a frame is in
beat ``k / 8`` at bits ``[8*(k%8) +: 8]`` of that port's ``tdata``, so byte 0
is ``tdata[7:0]`` of the first beat.

``tkeep`` must be all ones on all beats except the last. On the last beat it
must be contiguous from bit 0 and not zero (``0x01``, ``0x03``, up to
``0xFF``). The frame length is the number of ``tkeep`` bits set over all its
beats. Data bytes whose ``tkeep`` bit is low are ignored. Any other ``tkeep``
value is a *tkeep gap* and discards the frame, as described under Discards
below.

``tuser`` is sampled on the first beat of the frame, except the error bit,
which is sampled on the last beat. The values on other beats are ignored. The
fields are packed with the first field in the most significant bits:

================= ============== ============= ====================================
Field             Large build    Small build   Meaning
================= ============== ============= ====================================
``port_map``      [30:19]        [24:19]       Egress port bitmap, bit ``d`` for port ``d``
``stream``        [18:7]         [18:7]        Stream ID, copied to the egress ``tuser``
``class_id``      [6:4]          [6:4]         Traffic class 0 to 7
``color``         [3:2]          [3:2]         0 green, 1 yellow, 2 red, 3 treated as red
``cut_through``   [1]            [1]           Cut-through requested
``error``         [0]            [0]           Frame bad, sampled on the last beat only
================= ============== ============= ====================================

A frame may be from 1 byte up to the port's maximum frame length (register
``PORT``, at most 16,383 bytes) long. A frame is not checked against any
Ethernet minimum length.

The block stores the frame in cells of 64 bytes. Cell ``c`` holds frame bytes
``64*c`` to ``64*c + 63``, with beat ``j`` of the cell in cell bits
``[64*j +: 64]``, so the cell is eight consecutive beats in order. The bytes
after the end of the frame in its last cell are undefined and never leave the
block. A frame of ``L`` bytes takes ``ceil(L / 64)`` cells and as many pages.

``o_rx_tready`` falls only when the port's cell FIFO is full (it holds at least
3 cells) and while the core is in reset or initializing. It is the only flow
control toward the MAC. A beat that the block has taken is lost only as part
of a discarded frame.

Discards
~~~~~~~~

An ingress frame is bad when any of these happens, and the first cell in which
it happens is called the bad cell:

* a ``tkeep`` gap on any beat,
* the frame grows longer than the port's maximum frame length,
* the error bit is set on the last beat.

After a bad cell the port keeps ``o_rx_tready`` as usual and takes the rest of
the frame up to ``tlast`` without storing it. The bad cell itself is never
written.

A store-and-forward frame that is bad is discarded. None of its copies is
enqueued, nothing of it appears at any egress port, its pages are returned,
and it is counted per ingress port by cause (registers ``RX_TKEEP_GAP``,
``RX_OVER_LENGTH`` and ``RX_ERROR_BIT``). The frame counts under each cause
present on the beat that made it bad, and causes on later beats are not
counted. The error bit therefore counts only when nothing ended the frame
before its last beat.

A frame with an empty ``port_map`` is dropped at its first cell. Nothing is
allocated, nothing is sent, and it counts in ``RX_NO_DESTINATION``.

A bad cut-through frame is aborted. Its copies are already queued, and each of
them is sent as the cells stored before the bad cell, ended as described under
Egress stream. A cut-through frame whose first cell is bad was never enqueued,
so it behaves like a discarded store-and-forward frame.

Egress stream
-------------

Each egress port is an AXI4-Stream master. A beat is taken when
``o_tx_tvalid`` and ``i_tx_tready`` are both high. A beat that the block has
offered stays unchanged until it is taken. ``o_tx_tvalid`` can fall between
beats of a frame, so your monitor must not treat a gap as an error. Frames
leave one after another, and the beats of two frames do not interleave on
one port.

A frame leaves with the same bytes, in the same order and packing, as it
arrived. ``tkeep`` is all ones on all beats except the last, where it has the
``L % 8`` low bits set (all ones when ``L`` is a multiple of 8).

``tuser`` is 16 bits and valid on all beats of the frame:

============= ========== =====================================================
Field         Bits       Meaning
============= ========== =====================================================
``stream``    [15:4]     Stream ID from the ingress ``tuser``
``class_id``  [3:1]      Class of the queue the copy came from
``abort``     [0]        Set only on the last beat of a frame that is cut short
============= ========== =====================================================

A copy is cut short in two ways, and in both the last beat has ``tlast`` and
``abort`` set:

* An aborted cut-through copy carries the cells that were stored for it,
  all 64 bytes of each, and ``tlast`` with ``abort`` is on the last beat of
  the last such cell with ``tkeep`` all ones. Its length is therefore a
  multiple of 64 bytes and is at least 64. This applies to an ingress error,
  which cuts every copy at the bad cell, and to an admission refusal, which
  cuts only the refused copy at the refused cell (see Admission).
* A copy whose chain is broken by an uncorrectable link error carries a prefix
  of the frame and then ends on the next beat it sends. That beat can be a
  filler beat with ``tdata`` zero and ``tkeep`` all ones. Your model checks
  the beats before the last one against a prefix of the frame and does not
  check the last beat's data.

Queues and the scheduler interface
----------------------------------

Every egress port has ``NUM_CLASSES`` queues, one per class. A queue holds
copies of frames in the order they were enqueued, and a grant always takes the
oldest copy. The class of the ingress ``tuser`` selects the queue on every
destination port.

Enqueue time
~~~~~~~~~~~~

A copy placed on an empty queue shows in ``o_q_nonempty`` at the latest at
the rising edge given below, counted from the edge that takes the last beat of
a store-and-forward frame or the last beat of the first cell of a cut-through
frame. The copy is placed at the edge before.

========================================= =====
Frame                                     Edge
========================================= =====
Store-and-forward, one cell               11
Store-and-forward, more than one cell     13
Cut-through, from its first cell          11
========================================= =====

The copies of one frame are placed one per cycle in the order of their port
numbers, so a copy comes one edge later for each copy of its frame on a
lower-numbered port. Each of the following adds one edge to this bound:

* a cell that admission decides after the counted edge and ahead of the
  frame's last cell, or its first cell for cut-through, including earlier
  cells of the same port still in its cell FIFO,
* a cycle in which the write pipeline stalls, for a page or a bank slot
  (``alloc_stall``), for room in a chain-write queue, for room for frames
  waiting to be enqueued, for reclaim to take a discarded frame, or while the
  first cell of a cut-through frame waits for the writer end of the frame
  before it on its port,
* a cycle in which the oldest chain write not yet done waits in its link
  bank for a scheduled walker read, reclaim's ``RECLAIM_SHARE`` slot, the
  bank's wake from light sleep or an older free-list write of the same entry,
* a copy of another frame placed after the counted edge and before this copy,
* a cycle in which placement waits for a memory of the queue unit that a
  writer end, the final length of a queued copy, the copy-entry pool or the
  loading of a queue head after a grant takes,
* a cycle in which the frame, or a cut-through frame whose first copy is
  ahead of this copy, waits for the previous cut-through frame of its ingress
  port, for that frame's writer end or for its final length to be written to
  each of its queued copies.

The waits can overlap, so the sum is an upper bound. Cycles in which the
released frames waiting for reclaim are at their mark are not counted,
because enqueues of multicast and cut-through frames are held then and the
copies behind them wait. Nor are the cycles in which a flush is held up, when
such enqueues keep one cycle in three, those in which the flush of the copy's
own queue takes effect (see Leak sweep, audit and flush), or those in which
the queue of cuts to admission is short of room, which also holds such
enqueues.

Requests and grants
~~~~~~~~~~~~~~~~~~~

The scheduler asks for a frame on egress port ``p`` by driving
``i_deq_valid[p]`` high with the class in ``i_deq_class[p]``. A grant happens
at a rising edge where ``i_deq_valid[p]`` and ``o_deq_ready[p]`` are both
high, and it dequeues the head copy of queue ``(p, i_deq_class[p])``. Every
grant leads to one frame on egress port ``p``, whatever happens to the
queue afterwards.

The block chooses the port that may be granted one cycle ahead. It registers
the requests at every edge, picks one port in the next cycle from those
registered requests, the walker states and the queue heads, and registers
that choice. In the cycle after that, ``o_deq_ready`` can be high only on the
chosen port. A new request is therefore granted at the earliest at the third
rising edge at which it is held. A queue head that arrives counts for the
choice in the cycle it arrives, so a request that has been held for two edges
can be granted in the first cycle in which its queue shows ``o_q_nonempty``.
To be granted in the first cycle of a gate, raise the request two cycles
before the gate opens.

These rules apply to the handshake:

* ``o_deq_ready[p]`` is meaningful only while ``i_deq_valid[p]`` is high. It
  depends combinationally only on ``i_deq_valid[p]`` and ``i_deq_class[p]``
  of the same port and on registered state. The scheduler must not derive
  ``i_deq_valid`` or ``i_deq_class`` from ``o_deq_ready`` in the same cycle.
* Unlike an AXI valid, a request may be raised, dropped or changed to another
  class in any cycle. Only a cycle with both signals high is a grant. The
  choice is made for the class requested in the cycle before. A chosen port
  that changes its class is granted if the queue of the new class can be
  granted, and a chosen port that drops its request is not granted, so that
  cycle passes without a grant.
* At most one grant happens per cycle over all ports. When several ports can
  be chosen in a cycle, a round robin over port numbers picks one. The port
  after the last chosen one has the highest priority, and the port chosen for
  a cycle is not chosen for the cycle after it.
* ``o_deq_ready[p]`` is high only when the core is open, the egress port can
  start a frame, the requested queue shows ``o_q_nonempty`` with its head copy
  loaded, that queue is not being flushed, and no flush slot holds the grants
  of all ports (see Queue flush).
* A request whose queue empties is not an error and is not granted. It may be
  held, and it is granted once the queue shows a frame again and the port is
  chosen. ``o_deq_ready`` is low for a queue from the cycle its flush takes
  effect until the flush is done, also on a port that was chosen in the cycle
  before, and a request held on that queue is treated as on an empty queue.
* While a copy is being enqueued behind the only copy of a queue,
  ``o_deq_ready`` is low for that queue. This lasts one cycle, or longer if
  the enqueue has to wait.
* The egress port can start a frame while it still sends the previous one. Its
  first beat then follows the previous frame's ``tlast``.

When the scheduler raises requests on every port in one cycle, every requested
queue shows ``o_q_nonempty`` and every egress port is idle, the ports are
granted on consecutive cycles, one per cycle, starting two cycles later. A port
is idle when the last beat of its previous frame has been taken and no grant
is outstanding on it.

Queue exports
~~~~~~~~~~~~~

For each queue the block exports three signals that describe its head frame.

=================== ============================================================
Signal              Meaning
=================== ============================================================
``o_q_nonempty``    The queue holds at least one copy that can be granted
``o_q_head_length`` Length in bytes of the head frame, valid while non-empty
``o_q_head_bound``  The head frame is cut-through and its writer has not finished
=================== ============================================================

While ``o_q_head_bound`` is high, ``o_q_head_length`` shows an upper bound,
the maximum frame length of the frame's ingress port that was in force at the
frame's first beat. A commit can lower the maximum for the rest of a frame
already begun but never raises it, so the frame sent is never longer than this
bound. From the cycle in which the block has taken the writer's end, the bound
shows the frame's final length. When the writer
finishes, the export is refreshed to the final length and the bound flag
falls. For an aborted cut-through frame the final length is 64 times the
number of cells stored.

For a copy that heads its queue when the frame's last beat is taken, or that
is placed on an empty queue after it, the refreshed export, with the final
length and ``o_q_head_bound`` low, shows at the latest at the 11th rising edge
after the edge that takes the frame's last beat, or at the 3rd after the edge
that places the frame's last copy if that is later. The first three waits
listed under Enqueue time, counted for the frame's last cell, add to this
bound. So does each writer end of another ingress port that the block takes
after the last beat and before this one, by up to 3 edges and by the edges in
which it waits for the last copy of its own frame to be placed. Cycles in
which the released frames waiting for reclaim are at their mark are not
counted, because writer ends are held then. Nor are the cycles in which this
writer end, or one taken before it, waits for a walker finish that cuts a copy
of its frame on the way to admission (see Admission).

In any cycle in which ``o_deq_ready[p]`` is high, the export of queue
``(p, i_deq_class[p])`` describes the frame that a grant in that cycle takes.
If the bound flag is low, the frame sent has the exported length. If it is high, the frame sent is no longer than the exported length.
A grant in the same cycle as the writer's end can still see the flag high, and
the frame is then sent with its final length.

After a grant on a queue, the export of that queue can describe the granted
frame for up to 5 more cycles while the next copy is loaded, and
``o_deq_ready`` stays low for that queue in that time. Copies enqueued back to
back on one queue are placed one per cycle, and a copy placed on an empty
queue shows in its export from the next cycle. ``o_q_nonempty`` rises
only when the head copy can be granted, and falls when the last copy is
granted or flushed. When ``o_q_nonempty`` is low, ``o_q_head_length`` and
``o_q_head_bound`` are don't care.

Forwarding
----------

Store-and-forward
~~~~~~~~~~~~~~~~~

By default a frame is stored whole before it is queued. After its last beat
has been taken and all its cells are stored, one copy is enqueued for each set
bit of ``port_map`` (after admission, see below) on queue
``(d, class_id)`` of each destination ``d``. A frame that names its own
ingress port as a destination is forwarded there like any other.

Cut-through
~~~~~~~~~~~

A frame is forwarded cut-through when all of these hold at its first cell:

* its ``cut_through`` bit is set,
* it is longer than 64 bytes, so its first cell is not its last,
* the configured speed of its ingress port is at least the configured speed of
  each destination port (register ``PORT``, field ``SPEED``).

Otherwise it is a store-and-forward frame. A cut-through frame is enqueued on
every destination as soon as its first cell is stored, and a grant can start
it while the rest is still arriving. The egress does not overtake the writer,
so a cut-through copy carries no data from any other frame. If
the frame ends well, its copies are identical to store-and-forward copies.

Multicast
~~~~~~~~~

A frame with several destination bits set is stored once and read once per
copy. Every copy carries the same bytes, stream ID and class. The copies are
independent at egress: each is granted and sent on its own port at its own
time, and a flush of one queue or a refusal of one copy does not change
another copy, except that an ingress error aborts all copies of a cut-through
frame.

Order
~~~~~

These are the ordering rules that your model must enforce, and the only ones.

* Copies leave a queue in the order they were enqueued.
* Two frames from one ingress port that go to the same queue leave that queue
  in the order they arrived. This holds across a mix of cut-through and
  store-and-forward frames.
* The order between frames of different ingress ports on one queue is free.
  Your model must accept any interleaving that keeps each ingress port's own
  order.
* There is no order between different queues, including the queues of one
  port.

Admission
---------

Each cell is checked for all its copies before it is stored, one cell per cycle
over all ports, with all copies of the cell decided in the same cycle. The
accounts are these.

* ``Q``: cells charged to a queue. A cell adds one to ``Q`` of each queue
  whose copy admits it, and a copy returns all its cells to ``Q`` when it ends.
  A store-and-forward copy ends when its last beat is taken, when it is
  flushed, or when it is refused. A cut-through copy ends when its last beat
  is taken or when it is flushed. A refused or aborted cut-through copy is
  already queued, so it keeps its charges until it ends. From the refused
  cell on it is also charged for each cell of its frame that another copy
  admits, although it does not send them. The writer stores exactly these
  cells, and a cell that no copy admits is neither stored nor charged to any
  copy, so the refused cell itself is charged only when another copy admits
  it. Such a cell is charged as an admitted cell would be, to ``Q`` and, for
  its shared part, to ``I(p)``. It is never refused and does not count as
  admitted in the statistics. Every queued copy of a frame therefore pays for
  every page that is stored for the frame.
* ``R``: reservation of a queue (register ``RESERVATION``). Only queues of
  scheduled classes may have a reservation. The reserved part of a queue is
  ``min(Q, R)``, and the rest is shared.
* ``S``: shared pool size (register ``SHARED_SIZE``).
* ``U``: shared use. It is the sum of the shared parts of all queues, plus
  each allocated page that no queued copy pays for (``UNCHARGED_PAGES``).
  Such pages belong to discarded frames, flushed frames, frames whose last
  copy is done but whose pages are not yet freed, cut-through frames whose
  every copy was cut while the writer was active, and pages left behind an
  uncorrectable link. A page stays in ``U`` until it is freed.
* ``I(p)``: shared cells charged by the copies of frames from ingress port
  ``p``.

The decision for one more cell of a copy on queue ``q``, from ingress port
``p``:

============================= ================================================
Queue                         Admitted when
============================= ================================================
Scheduled, ``Q < R``          Always. Reserved cells are exempt from every
                              other limit, including ``I(p)`` and the backlog.
Scheduled, ``Q >= R``         Only if the class has overflow enabled, under
                              the best-effort rule with the class's alpha
Best effort                   ``Q < ⌊alpha × (S − U)⌋`` and ``I(p)`` below
                              the port's ingress limit
============================= ================================================

Alpha is ``2^k`` with ``k`` from −6 to 3, set per class for green and for
yellow cells. The product ``alpha × (S − U)`` is rounded down to a whole
cell, so with a negative ``k`` its fraction is dropped (``SHARED_SIZE`` 319,
alpha 1/64 and an empty pool admit 4 cells). A red frame (color 2 or 3) is refused at its first cell for every
copy, scheduled copies within their reservation included. When more copies wait
in the enqueue backlog than the backlog mark, every best-effort copy of a frame
that starts then is refused at its first cell. Scheduled copies are never
refused for backlog. The enqueue backlog drains at least one copy per cycle,
except that enqueues of multicast and cut-through frames wait while the
released frames waiting for reclaim are at their mark, and keep one cycle in
three while a flush is held up (see Leak sweep, audit and flush).

A scheduled queue above its reservation is compared like a best-effort queue,
with its whole ``Q`` against ``⌊alpha × (S − U)⌋``. All copies of one cell are
decided against the same ``I(p)``, the value before that cell's charges. A
frame that ends with an ingress error returns the charges of its
store-and-forward copies when its last cell, the one that carries the error, is
decided. ``DEPTH`` and ``INGRESS_SHARED`` show the accounts as they are when the
register read reaches the core, with no delay of their own. A copy's charges
are returned to ``DEPTH`` and ``INGRESS_SHARED`` within 2 core cycles of the
edge that takes its last beat. The shared use in the compare
is the value from a fixed number of cycles earlier, at most 8 (the design uses
the value 5 cycles before the ``Q`` that the decision reads). A decision whose
outcome would differ with any value of ``U`` seen in the last 8 cycles can go
either way, and your model must accept both there. All other decisions are
exact.

A refused cell ends that copy only:

* A copy refused at the first cell of its frame is never enqueued and is
  dropped, also for a cut-through frame.
* For a store-and-forward frame, the copy is dropped. Its earlier charges are
  returned at once, and the other copies go on. A frame left with no copy is
  discarded as a whole.
* For a cut-through frame, the copy is already queued. It keeps an aborted
  flag and a final cell count of its own, is sent with the cells admitted
  before the refusal and ends with ``abort``. The writer goes on for the other
  copies, which are sent whole. The copy also keeps the number of cells it was
  charged for, which is larger than the number it sends when another copy
  admitted the refused cell, and returns that number to ``Q`` when it ends.

A cut-through copy that ends while its writer is still active (flushed,
dropped for lack of a copy entry, or ended by its walker) is cut at admission.
The cut takes effect at admission a few cycles after the request that ends the
copy. From then on the copy is charged for no further cell, and in the same
step it returns every charge it has taken so far, to ``Q`` and to ``I(p)``,
including the cells admitted while the cut was on its way. Nothing is left for
the writer end then. Only a cut that reaches admission after the frame's last
cell was decided does not take effect there, and such a copy keeps its
charges and returns them when the writer ends. Cuts of several
copies of one frame on consecutive cycles all take effect.

The table gives, for each source of a cut, the core cycles from its request to
the cycle from which the copy's charges are out of ``DEPTH`` and
``INGRESS_SHARED``. The request is the cycle in which the walker raises its
finish, the flush offers its removal, or the dropped copy is enqueued. The
figures hold whenever the frame's last cell is decided after the cut reaches
admission.

============================ ============================ ====== ======
Source of the cut            Cycles                       Large  Small
============================ ============================ ====== ======
Copy dropped for lack of a   7                            7      7
copy entry
Flush removal                ``NUM_PORTS + 9``            21     15
Walker finish                ``NUM_PORTS + 10 +           29     20
                             ⌈(NUM_PORTS + 2) / 2⌉``
============================ ============================ ====== ======

Each figure adds the source's longest wait for the frame state's readers' port
(given under Pages that no copy pays for, with the cycle that a walker's finish
takes to reach it), up to 3 cycles in the queue of cuts (2 for a drop), and 5
cycles through the write pipeline and admission. While a flush removes copies whose writer is still active on
consecutive cycles, a walker's finish that cuts its copy can also wait one
cycle for each of those removals.

Each copy records its ingress port and the number of cells it charged to
``I(p)``, and returns that number when it ends, whatever ``Q`` and
``R`` are by then. Charges are returned exactly once per copy. A copy ended
by a broken chain, before or after its frame's length is known, returns
exactly the cells it was charged, so its queue's ``DEPTH`` and every account
come back to zero once the queue is empty and the sweep has freed what the
copy left behind.

Pages that no copy pays for
~~~~~~~~~~~~~~~~~~~~~~~~~~~

A copy's charges come back when the copy ends, not when its pages are freed,
so a page can stay allocated after every copy that paid for it has ended.
Such a page counts in ``U`` as uncharged until it is freed. This covers pages
that wait for reclaim, pages of discarded frames, and the pages a lone walker
leaves behind an uncorrectable link, also those that the frame's writer stores
after the walk stopped. Pages that a lone walker has read but not yet freed
stay charged to its copy until the copy ends and are counted in ``U`` when its
charges return, so they are never outside both ``Q`` and ``U``.

When a cut at admission leaves a cut-through frame whose writer is still
active with no copy that pays for it, the pages stored for the frame so far
count in ``U`` from that cut, within the figure of the cut's source given under
Admission. They are the pages of every cell of the frame that admission decided
before the cut with at least one copy admitted, also those whose page is
allocated after the cut. Admission takes no further cell of the frame, so the
writer stores no page after it. These pages stay in ``U`` until the writer end
is taken by the records, and from then on they count as the pages of a released
frame whose last reference was the writer end. When the cut is a lone
walker's, only the head page is counted at the cut, because the walker has
freed the pages it read and counts itself those it left behind an
uncorrectable link. Pages that the writer stores after such a walk stopped
count in ``U`` from the writer end.

No copy's end waits for reclaim. Released frames wait in the queue unit, and
their pages are counted in ``U`` in the order of release, whatever reclaim
takes. While the released frames held there reach a mark, the queue unit holds
back the sources that could release more, before they take effect and before
their charges come back: grants of multicast and cut-through copies, flush
removals, enqueues of multicast and cut-through frames, and writer ends.
Walker finishes are never held, and the queue unit has room for every release
that can still come while the sources are held.

A released frame's pages are outside both the charges and ``U`` from the cycle
in which its last paying copy's charges reach admission until its pages are
counted in ``U``, because the frame state decides the release only when it
takes that copy's end. This gap is at most

``G = NUM_PORTS + 9 + ⌈(NUM_PORTS + 2) / 2⌉``

core cycles, 28 in the large build and 19 in the small one. ``G`` is the sum
of the steps of the longest path, a walker's finish, given in the table below.

.. list-table::
   :header-rows: 1
   :widths: 70 30

   * - Step
     - Cycles
   * - The walker raises its finish no later than the cycle in which its last
       beat is taken, which is the cycle in which its charges reach admission
     - 0
   * - The finish is registered in the queue unit and reaches the frame state
     - 1
   * - Longest wait for the readers' port, from the table below
     - ``NUM_PORTS + 1 + ⌈(NUM_PORTS + 2) / 2⌉``
   * - The readers' port reads both parts of the frame state, decides and
       registers the release
     - 3
   * - The queue unit adds the pages of the releases of both ports in that
       cycle and registers the count
     - 1
   * - Admission registers the count, adds it to the other uncharged pages of
       the cycle and to ``UNCHARGED_PAGES``
     - 3

The other sources take less. A flush removal's charges reach admission in the
cycle after the frame state takes it. A dropped copy's charges reach admission
two cycles after the drop, one cycle after its request reaches the readers'
port. The charges that a writer end returns follow the acceptance of the end,
which reaches the writer's port in the next cycle and waits there at most one
cycle.

A lone walker is the exception to the first step. It frees the pages behind it
as it reads them, and those it still holds when its charges return are counted
in ``U`` at that cycle, but it raises its finish only once the last of them has
passed the allocator's free port, which takes one free a cycle from all
walkers, reclaim and the sweep. Its frame is then released with the head page
alone, and that one page is outside both the charges and ``U`` from the
charge return until ``G`` cycles after the later of the return and the finish.
The wait for the free port has no fixed bound in the design.

No stage after the frame state waits. Each release carries its frame's cells:
the writer's part of the frame state keeps them, written at the init of a
store-and-forward frame from its length and at the writer end from the final
length, and a flush removal or a dropped copy that releases an unshared frame
carries the cells of its copy. The queue unit counts the releases of both
ports in the cycle after their decision. A frame whose other pages a lone
walker freed is counted as its head page alone.

The design asserts the bound in three parts, and that each released frame is
counted exactly once. The queue unit asserts ``G − 3`` cycles (25 in the large
build, 16 in the small) from the request that ends the frame's last reference
to its count output. The request is the cycle in which the walker raises its
finish, the flush offers its removal, the dropped copy is enqueued, or the
records take the writer's end. Admission asserts that a count is in
``UNCHARGED_PAGES`` 3 cycles after it is offered. The testbench checks ``G``
from the cycle in which a frame's last charges reach admission to the cycle its
pages are in ``U``, for a frame released with its head page alone from the
later of that cycle and the lone walker's finish.

The frame state serves its requests on three ports, one operation a cycle on
each. The table gives each source's longest wait for its port, in core cycles
from the cycle its request reaches the frame state. A walker's finish reaches it
one cycle after the walker raises it.

================================ ========= ====================================
Source                           Port      Longest wait
================================ ========= ====================================
Grant of a shared copy           Grant     0
Writer end                       Writer    1
Init of a multicast or           Writer    1
cut-through frame
Walker finish, dropped copy      Readers   ``NUM_PORTS + 1 + ⌈(NUM_PORTS + 2) /
                                           2⌉``: 20 in the large build, 11 in
                                           the small one
Flush removal                    Readers   ``NUM_PORTS + 1``, or 2 while the
                                           flush takes a slot of its own
================================ ========= ====================================

The readers' port serves the walkers, the flush and the enqueue in round robin,
so a request waits for each of the ``NUM_PORTS + 1`` others at most once. With
the chosen request it ends every other waiting finish and dropped copy of the
same frame, so finishes of one frame that wait together take one operation. While
a flush takes its own slot in every third cycle, up to ``⌈(NUM_PORTS + 2) / 2⌉``
of those slots fall into that wait. A finish that cuts its copy under an active
writer also waits while the queue of such cuts to admission is short of room.
Such a finish never ends a frame's last reference, because the writer end of
its frame waits behind it. Serving the oldest request first would not shorten
the longest wait, since a request can still find each other source ahead of it
once.

A cut-through writer whose every copy has ended (flushed, dropped for lack of
a copy entry, or ended by its walker at a refusal, an abort or a broken chain)
stops storing the frame. The rest of the ingress frame is
taken at the port as usual and dropped, and no page is allocated for it. The
writer ends when the frame's last beat is taken. The removed copies returned
their charges at their cuts, and the pages the writer stored count in ``U`` as
uncharged from the last cut until reclaim frees them.

A scheduled cell within its reservation is always admitted. While more than
the commit margin of uncharged pages waits for reclaim with the shared pool
full, the free pages can fall below the unused reservations, and such a cell
can then wait in the write pipeline for a free page. The wait is bounded as
given under Budgets.

When ``SWEEP_AUTO.ENABLE`` is set, the block starts a leak sweep by itself
after a walker or reclaim stops on an uncorrectable link, as soon as no sweep
runs. Several such stops before the sweep starts need one sweep only.

With ``N`` congested best-effort queues of one alpha and nothing else in the
shared pool, each queue settles at ``alpha × S / (1 + N × alpha)``.

Clocks and resets
-----------------

The core domain (``i_clk``, ``i_rst_n``) holds all the logic, all registers
and all stream and scheduler ports. The APB domain (``i_pclk``,
``i_presetn``) holds only the APB slave and its side of the bridge into the
core. The block is timed for ``i_clk`` at 425 MHz and ``i_pclk`` at up to
100 MHz. The bridge itself works at any ratio of the two clocks from
``i_pclk`` at a quarter of ``i_clk`` to four times ``i_clk``, so a faster APB
clock needs only the APB side timed again. ``i_pclk`` may stop between
accesses. Each reset input passes through a two-stage synchronizer that asserts at
once and releases on the clock, so you can assert and release it at any time
relative to its clock, and even a pulse shorter than a cycle resets the domain.
Behind the synchronizer, reset is synchronous and active low. Internal state
is cleared at the first rising edge at which the reset input is low, except in
the APB slave, as given under APB reset. Memories are never cleared, and your tests
should start from random memory contents. The queue unit keeps a bit for each
word of the frame state's readers' part, cleared by reset, and reads a word as
zeros until it is first written, so that its copies agree from reset on.

Port timing
~~~~~~~~~~~

No path runs through logic from an input port to an output port within one
cycle, except the paths in the table below. The block is timed with 30% of the
clock period left to the logic outside it on each side of a port, so each of
these paths must fit in the 40% left between its two ports.

============================================== =============================================
Output                                         Combinational from
============================================== =============================================
``o_deq_ready``                                ``i_deq_valid`` and ``i_deq_class``, because
                                               a grant answers the class requested in the
                                               same cycle
``o_prdata``, ``o_pready``, ``o_pslverr``      ``i_psel``, ``i_penable`` and ``i_paddr``,
                                               because an access to an unmapped address ends
                                               with ``PSLVERR`` in its first cycle
``o_rx_tready``, ``o_tx_tvalid``,              ``i_rst_n``, which closes these ports at once
``o_deq_ready``, ``o_q_nonempty``, ``o_irq``
``o_prdata``, ``o_pready``, ``o_pslverr``      ``i_presetn``, which closes the APB port at
                                               once
============================================== =============================================

Each unit inside the block is laid out on its own, with the same 30% of the
period on each side of its ports, so a path may pass the input-to-output logic
of one unit only. The table below gives the input-to-output paths that remain
in the units.

================== ============================ =========================================
Unit               Output                       Combinational from
================== ============================ =========================================
``ism_bank``       None                         The write ready and busy flags of each
                                                bank come from their own registers, and
                                                the read readies from the read slots. A
                                                write goes from its inputs into the
                                                macro registers only.
``ism_link``       None                         Every request waits in an input slot,
                                                and the readies, read responses,
                                                chain-write completions, busy flags and
                                                reports come from registers.
``ism_alloc``      ``o_rebuild_start``          ``i_list_rvalid``,
                                                ``i_list_uncorrectable`` and
                                                ``i_bank_awake``, because a cut starts
                                                the rebuild in the cycle of the pop
                                                response
``ism_alloc``      ``o_rebuild_push_ready``     ``i_verdict_valid``, ``i_verdict_page``
                                                and ``i_rebuild_push_page``, because a
                                                rebuild push gives way to a free verdict
                                                of its bank
``ism_power``      ``o_bank_write_wait``        ``i_alloc_available``, masked with the
                                                allocation set and the registered write
                                                wait
``ism_power``      ``o_bank_drain_start``       ``i_settings`` (the dwell, the minimum
                                                awake count and the pressure limit),
                                                because a drain is announced in the cycle
                                                it is decided
``ism_audit``      ``o_rebuild_done``           ``i_bump`` and ``i_bank_awake``, because
                                                the scan ends at the bump pointer of an
                                                awake bank
``ism_write_pipe`` ``o_alloc_valid``,           ``i_alloc_available``,
                   ``o_alloc_bank``,            ``i_bank_write_ready``,
                   ``o_alloc_stall``,           ``i_alloc_index``, ``i_chain_ready``
                   ``o_bank_write_valid``,      and ``i_writer_end_ready``, because the
                   ``o_bank_write_page``,       bank of a cell is chosen in the cycle of
                   ``o_chain_valid``,           its write
                   ``o_chain_next``
``ism_write_pipe`` ``o_cell_ready``             ``i_cell_valid`` and ``i_cell_info``
``ism_egress``     ``o_held_valid``,            ``i_tx_tready``, because a copy's charges
                   ``o_return_valid``           return with the last beat taken
``ism_egress``     ``o_finish_cut``             ``i_writer_end_notify`` and
                                                ``i_writer_end_notice``, because a writer
                                                end in the finish cycle clears the cut
``ism_queue``      ``o_deq_ready``,             ``i_deq_valid``, ``i_deq_class``,
                   ``o_walk_valid``, ``o_walk`` ``i_walker_idle``, ``i_open`` and the
                                                class settings, because a grant answers
                                                the class requested in the same cycle.
                                                The charge returns come from a register.
================== ============================ =========================================

Each of these paths starts at registers of the unit that drives the input and
ends in registers of the unit that takes the output. The allocator's offer
(``o_alloc_available``, ``o_alloc_level``, ``o_alloc_index``), its free
readies and its checks to the audit (``o_check_valid``, ``o_check_page``,
``o_check_head``) come from registers, and the audit takes the allocated page
from the write pipeline's ``o_bank_write_page``. A walker reports a held page's
free (``o_held_free``) from a register.

The allocator registers each bank's offer from the power state, the rebuild
state and the cache level that the bank will have in the next cycle. The
power manager announces a drain on ``o_bank_drain_start`` in the cycle it
decides it, and shows the bank draining from the next cycle on. The offer is
withdrawn at the announcement, so a cell can take a page of the bank in the
cycle of the announcement but never once the bank drains, and that page is in
the bank's free count before the power manager first tests the bank for its
shutdown. A bank that wakes or returns from a drain is offered one cycle after
its state changes. The list requests of a bank take the power state from
registers as well.

The allocator takes frees into these input slots:

========================== =========================================== ======
Requester                  Input slot                                  Depth
========================== =========================================== ======
Walker free                One slot per egress port                    2
Reclaim free               One slot                                    2
Sweep free                 One slot                                    2
========================== =========================================== ======

A free ready means that the source's slot has room, so every source can hand
over a free in the same cycle. The allocator grants one free a cycle from the
slots, round robin, to a slot whose bank has room for it, and the check to the
audit goes out with the grant. The total free count (``o_free_count``) counts
a free when its slot takes it, and the bank counts count it at its grant. A
walker raises ``o_held_free`` in the cycle after the allocator takes a held
page, and shows idle only after that. A sweep's drain waits for every free
that a source had handed over or offered at the drain point to be granted.

The link memory unit takes requests into these input slots:

========================== =========================================== ======
Requester                  Input slot                                  Depth
========================== =========================================== ======
Walker link read           One slot per egress port                    1
Reclaim read               One slot, served in order                   2
Free-list pop, push and    One slot per bank, served in order          2
null write
Chain write                The chain-write queue of each bank          4
========================== =========================================== ======

A ready means that the slot has room, so a request is taken in the cycle it
arrives whenever its slot is not full. The bank arbiters serve the slots, and
a read returns ``LINK_READ_LATENCY`` cycles after its grant, which is at least
one cycle after the slot took it. Walkers, reclaim and the allocator match the
responses to their reads by order, and every requester sees its own responses
in the order of its requests.

Core reset
~~~~~~~~~~

While ``i_rst_n`` is low, the stream, scheduler and register ports are closed
at once, without waiting for the synchronizer:

================== ============================================================
Port               During core reset and initialization
================== ============================================================
``o_rx_tready``    Low on all ports
``o_tx_tvalid``    Low on all ports. A frame being sent is cut off without
                   ``tlast``
``o_deq_ready``    Low on all ports
``o_q_nonempty``   Low for all queues
``o_irq``          Low
APB                An access ends with ``PSLVERR``, see Register access
================== ============================================================

A core reset abandons all frames in the block: frames being received, queued
and being sent. All pages become free, accounts and counters return to
zero, registers return to their reset values, and the interrupt status is
cleared. No data stored before the reset ever leaves an egress port after it.
The AXI4-Stream peers must be reset with ``i_rst_n``, because the first beat
after the reset starts a new frame.

After the release, the ports stay closed for the post-reset initialization.
Count the rising edges of ``i_clk`` at which ``i_rst_n`` is sampled high, the
first such edge being edge 1. The synchronizer releases the core after edge 2,
and the initialization takes ``INIT_CYCLES`` (16) more edges. The ports are
closed through edge ``INIT_CYCLES + 2`` = 18 and open in the cycle after it,
so the earliest beat, grant or register access is taken at edge 19. If your
testbench changes ``i_rst_n`` away from the clock edge, the synchronizer can
add one cycle. Your testbench should check that nothing is taken at edges 1 to
18 and that ``o_rx_tready`` of each ingress port is high from edge 20 at the
latest. A beat offered in the first open cycle must be taken and must start a
frame.

APB reset
~~~~~~~~~

A reset of the APB domain alone abandons the APB transfer in progress and
clears no register, because all registers live in the core domain. While
``i_presetn`` is low, ``o_pready`` is low. The datapath keeps running on its
active settings, and ``o_irq`` is unaffected. A write that was abandoned by the
reset has taken effect either completely or not at all. The bridge never
replays a write and never completes a later read with data of an abandoned
one. The APB slave takes the assertion of ``i_presetn`` on the next rising edge
of ``i_pclk`` and is in reset from the edge after, also when ``i_pclk`` was
stopped at the assertion. An access that the slave takes at that first edge is
carried out whole. An access whose setup phase is in the first cycle after
``i_presetn`` rises must complete normally.

Meeting points
--------------

This table gives the outcome wherever two requests can meet on one queue,
frame, page, link entry, bank or counter. Where it says "free", either order
is correct and your model must accept both.

=============================== ==============================================
Requests that meet              Outcome
=============================== ==============================================
Enqueue and grant on one        Both happen. The grant takes the old head, the
queue in one cycle              new copy goes to the tail. On an empty queue
                                the new copy cannot be granted in that cycle.
Flush and grant on one queue    A granted copy is always sent whole. From the
                                cycle the flush takes effect, ``o_deq_ready``
                                is low for the queue until the flush is done.
Flush and a walker of another   The walker is not affected, and no page it
copy of the same frame          still reads is freed.
Flush and the active writer of  The copy is removed, admission stops charging
a cut-through copy              it and returns its charges at the cut (see
                                Admission). The writer goes on for the other
                                copies, or stops storing if none is left. The
                                frame's pages are freed only after the writer
                                and all other copies are done with them.
Frame-state updates of one      Grants, finishes, flushes, drops and the
frame in one cycle              writer's end of one frame can all be taken in
                                one cycle. The frame is released exactly once,
                                and its pages are counted once. A grant that
                                meets the end of another copy may still count
                                that copy, and its walker is then not lone.
Grant in the same cycle as the  The copy is sent with the final length and, if
writer's end of its frame       aborted, ends with ``abort``. The export can
                                still show the bound flag in that cycle.
Commit against traffic          Settings change between two cells. Every cell,
                                with all its copies, is decided under one set.
                                A frame's cut-through choice uses the speeds at
                                its first cell, and a copy's class priority is
                                taken at its grant. A frame within both the old
                                and new maximum length is never discarded for
                                length, one beyond both always is, otherwise
                                free. Which cell is the first under the new
                                settings is free within the commit time.
Allocation and free in one bank Both are taken. The freed page can be
in one cycle                    allocated from the next cycle on.
Drain chosen while a cut-       The draining bank gets no new pages, so the
through frame writes into it    frame's later cells go to other banks. Pages
                                already in the bank stay valid, and the bank
                                shuts down only when all its pages are free.
Link write and link read of one A read never passes a write to the same entry
entry                           that was issued in the same cycle or earlier.
                                It returns the written value. Writes and
                                free-list pops of one entry are performed in
                                the order they were taken, a free-list
                                access before a chain write taken in the same
                                cycle.
Scrubber write-back and a write The newer write wins. A write-back is dropped
to one link entry               when the entry was written after the scrubber
                                read it.
Leak sweep and frees            The sweep scans only after all frames of the
                                old epoch are released and the free pipeline is
                                empty. Later frees are of new-epoch pages,
                                which the sweep never frees. In each bank it
                                scans only indices below the bump pointer.
                                The free pipeline counts as empty once every
                                free that was waiting at a source when the last
                                old frame ended has been taken and checked.
                                Frees requested after that point do not hold
                                the scan back.
Free into a bank being rebuilt  The page is pushed on the list only if the
                                rebuild scan has passed its index, otherwise
                                the scan finds it.
Allocation of an allocated      Refused and counted, with an interrupt. Pages
page, free of a free page       are not changed. A refused free is taken and
                                counted in ``free_count`` like any other, and
                                taken out again when it is refused, 3 cycles
                                later.
Reads and writes in one data    First-cell reads go first, then scheduled
bank                            reads. A read competes from the cycle after
                                its port's read slot takes it, so a write in
                                the cycle the read is taken goes first.
                                Writes and best-effort reads take turns when
                                both wait. The write turn is kept only for a
                                write that could not be placed two cycles
                                before, because the bank registers the write
                                wait. Otherwise a best-effort read goes at
                                once, and a write that arrives with it waits
                                one cycle or goes to another bank.
Counter update and read         Free. The read returns the value before or
                                after the update, with both halves of a 48-bit
                                counter from the same value.
Counter update and clear        Free. The update is counted or lost.
=============================== ==============================================

Frame and page lifetime
-----------------------

The rules below decide when pages return, and they bind the design's frame
state, walkers, reclaim and sweep. You see their effect in the free count and
the allocation and free observation points.

* The first page of a frame, its head page, holds the frame's records and is
  always the last page of the frame to be freed.
* Whether the walker of a copy frees pages behind it is decided once, at the
  grant. It does so when its copy is the only one left (no other copy queued
  or being sent, the writer not counted), and the decision is recorded in the
  frame state. A walker that was not lone at its grant never frees a page,
  even when the other copies finish before it. A copy cut short by admission
  is never lone, because it reads only part of the chain, so its frame is
  released whole and reclaim frees the rest.
* A lone walker frees each page except the head once it has read the page's
  data and its link. When the frame is released, only its head page is freed,
  also after an uncorrectable link error. Pages it could not reach are left to
  the leak sweep.
* Any other frame is released whole when its reference count drops to zero,
  whoever drops it (the last walker, a flush, or the writer's end). While
  reclaim cannot take another released frame, the release waits, but the
  frame's pages count in ``U`` from the moment its last reference is dropped.
  Reclaim then follows the chain, frees every page after the head, and frees
  the head last. If reclaim meets an uncorrectable link, it stops, frees the head, and
  leaves the rest to the sweep.
* The leak sweep flips the epoch, waits until all frames of the old epoch are
  released and their writers have ended, then frees the pages still marked
  allocated in the old epoch. In each awake bank it scans only indices below
  that bank's bump pointer.
* A frame belongs to the epoch in which its head page is allocated, and every
  page of it is marked with that epoch, also one that its writer stores after
  a flip. It is live from that allocation until its head page is freed, by the
  walker of an unshared frame or by reclaim. Pages that a lone walker or reclaim leaves
  behind an uncorrectable link are added to ``U`` when the walk stops, and
  the pages that the frame's writer stores after that are added when the
  writer ends. Each sweep free takes one page out of ``U`` until all pages so
  added have left it.

The model checks of the page ownership protocol (see the model document) fixed
these further rules. Each was needed to remove a counterexample.

* A frame is handed to the queues only after the previous frame of the same
  ingress port has been handed on or discarded, so a cut-through frame never
  passes the store-and-forward frame before it.
* A cut-through writer end is sent only after the frame state of its frame has
  been set up, and copies of a shared frame become visible to the scheduler
  only after that set-up.
* A free page is pushed only onto a free list with no pop in flight. If both
  lists of the bank have a pop in flight, the free waits.
* When an uncorrectable pop cuts a bank's lists, both lists are dropped, pops
  in flight and frees waiting for a push are dropped with them, and the bank
  is rebuilt by a scan. During the scan, a free is pushed if its index is
  below the scan index, or equal to it in the cycle that the scan reads it.

Errors
------

==================================== ==========================================
Event                                Response
==================================== ==========================================
``tkeep`` gap, over-length frame,    Store-and-forward frame discarded,
error bit on the last beat           cut-through frame aborted. Counted per
                                     ingress port (``RX_TKEEP_GAP``,
                                     ``RX_OVER_LENGTH``, ``RX_ERROR_BIT``).
Empty ``port_map``                   Frame dropped, ``RX_NO_DESTINATION``.
Cell refused by admission            That copy dropped or cut short, counted
                                     per queue by reason (``DROP_*``).
Single-bit link error                Corrected inline, counted in
                                     ``LINK_CORRECTED``, captured, written back
                                     by the scrubber, interrupt
                                     ``LINK_CORRECTED``.
Double-bit error on a walker read    Copy ends with ``tlast`` and ``abort``,
                                     rest of the chain left to the sweep,
                                     counted in ``LINK_UNCORRECTABLE`` and
                                     ``TX_ABORTED``, interrupt
                                     ``WALK_UNCORRECTABLE``.
Double-bit error on a free-list pop  List cut, bank rebuilt by a scan, counted
                                     in ``LIST_CUTS``, interrupts
                                     ``LIST_UNCORRECTABLE`` and, at the end,
                                     ``REBUILD_DONE``. The bank gives no page
                                     and is not shut down until its rebuild
                                     ends. Banks are rebuilt one at a time,
                                     lowest first.
Double-bit error on a reclaim read   Reclaim walk stops, head freed, rest left
                                     to the sweep, interrupt
                                     ``RECLAIM_UNCORRECTABLE``.
Double-bit error on a scrub read     Counted, captured, no write-back,
                                     interrupt ``SCRUB_UNCORRECTABLE``.
Double allocation or double free     Refused, counted in ``PAGE_FAULTS``,
                                     captured in ``PAGE_CAPTURE``, interrupt
                                     ``DOUBLE_ALLOC`` or ``DOUBLE_FREE``.
No free page in the awake set        Cell waits, a bank wake is forced, cycles
                                     counted in ``STALL_CYCLES``, interrupt
                                     ``PAGE_STALL``.
Copy-entry pool empty                Copy dropped, ``DROP_COPY_POOL``,
                                     interrupt ``COPY_POOL_EMPTY``. Cannot
                                     happen with legal settings.
Page-count audit mismatch            ``AUDIT_STATUS.MISMATCH``, interrupt
                                     ``AUDIT_MISMATCH``. Raised when the sum
                                     differs for more than 8 cycles in a row,
                                     never while a bank is rebuilt, and raised
                                     again after a clear while it still
                                     differs.
Invalid commit                       Refused, active settings unchanged,
                                     ``COMMIT_STATUS.REFUSED`` with the reason,
                                     interrupt ``COMMIT_REFUSED``.
Sweep past its timeout               Sweep ends blocked, ``SWEEP_STATUS``,
                                     interrupt ``SWEEP_BLOCKED``.
Unmapped APB address, core in reset  ``PSLVERR``.
==================================== ==========================================

Scheduled first-beat latency
----------------------------

For a grant of a scheduled-class copy at an idle egress port, with
``i_tx_tready`` held high from the grant on, the first beat of the frame must
be taken within 20 cycles of the grant. You measure the latency as the number
of rising edges from the edge that takes the grant to the edge that takes the
first beat. The stages add up as follows. The port is chosen in the cycle
before the grant, so the choice adds nothing to this latency. A queue can be
granted only once its head copy is loaded (see Queue exports), so the loading of
the next copy after a grant adds nothing to it either.

=========================================================== ======
Stage                                                       Cycles
=========================================================== ======
Port choice, in the cycle before the grant                  0
Grant register (the walker takes the copy)                  1
Head-cell read issue, taken by the port's read slot         1
Read slot, granted with first-cell priority in its bank     1
Light-sleep wake of the bank past the read slot cycle       0
Bank read (``BANK_READ_LATENCY``)                           5
Cell buffer write                                           1
Beat register (``o_tx_tdata``)                              1
Total                                                       10
=========================================================== ======

A read that enters its slot also wakes its bank from light sleep, so the first
cycle of the wake overlaps the slot cycle. The bank decides the read one cycle
before its macro takes it, so the read leaves the slot once the bank has been
out of light sleep for ``LIGHT_SLEEP_WAKE`` cycles, and a build with a wake
time of ``w`` cycles adds ``w - 1`` cycles to this row (none at the default
of 1). The bank read takes the macro address register, the
macro read, a register at the bank, a copy of every bank register for each
group of three ports, and a register at the port after the group's routing.
The remaining 10 cycles cover waiting for earlier first-cell reads in the same
bank. Because only one grant happens per cycle and first-cell reads have top
priority, at most one such read is ahead in normal operation. The head-cell
read is issued from the copy's cached head page and does not wait for any
other memory. A cut-through copy has its first cell stored before it is
queued, so the same limit applies.

Budgets
-------

The figures below are the requirements. Each is checked by a top-level test on
the large build, and its test reports the measured value.

Line rate at 10 Gb/s is 23.5 bits per core cycle, and each frame takes 20
bytes of preamble and gap on the line. A line-rate source models a MAC that
cannot be paused. It starts a frame of ``L`` bytes every
``(L + 20) × 8 / 23.53`` cycles on average, and while ``o_rx_tready`` is low
it keeps the bytes in a FIFO of 2,048 bytes. An overflow of that FIFO is a
lost frame.

On the egress side the testbench keeps ``i_tx_tready`` high, and its scheduler
model paces the grants of each port at line rate, so that a port is granted
its next frame no earlier than the line time of the previous one.

.. list-table::
   :header-rows: 1
   :widths: 25 20 55

   * - Quantity
     - Requirement
     - How the testbench measures it
   * - Cell rate, 64-byte frames, all ports
     - 0.420 cells per cycle each way
     - Each ingress port has a line-rate source with 64-byte frames (one
       frame per 28.6 cycles). Count data writes and data reads per cycle over
       the run. No source FIFO may overflow.
   * - Worst cell rate, 65-byte frames
     - 0.830 cells per cycle each way
     - As above with 65-byte frames, two cells each, with the minimum awake
       count at 2 so that the run starts on two banks. Bank-slot pressure
       may wake more banks during the run.
   * - Data writes per stored cell
     - Exactly 1
     - Count ``bank_write_valid`` against the cells of stored frames.
   * - Data reads per delivered cell
     - Exactly 1 per copy
     - Count ``read_valid`` with ``read_ready`` per port against the cells
       sent on that port.
   * - Link accesses per delivered cell
     - At most 2
     - Count ``link_access_valid`` over all banks by ``link_access_kind``,
       leave out the scrub kinds, and divide by the cells delivered, a
       multicast cell once per copy. Report each kind.
   * - Scheduled loss under 4:1 best-effort overload
     - None within the reservation over 20,000 cycles
     - Every port at line rate, best effort aimed at a quarter of the ports so
       that each of them gets four times its rate, scheduled streams within
       their reservations from the same ingress ports. All scheduled frames
       must be delivered.
   * - Scheduled first beat
     - At most 20 cycles
     - Per grant as described above, with gates opening on all ports in the
       same cycle.
   * - Awake banks, 20% load, 256-byte frames
     - At most 4 of 16 on average
     - Average the number of set bits of ``bank_awake`` over 20,000 cycles
       after 40,000 cycles of settling.
   * - Step from 20% to 100% load on all ports
     - No frame lost to wake latency
     - Line-rate sources on all ports. No source FIFO overflows, and each
       frame is delivered or refused as the model predicts. The test also
       reports the cycles with ``alloc_stall`` high while ``alloc_available``
       is all low.
   * - Best-effort share with ``N`` congested queues
     - Within 2% of ``alpha × S / (1 + N × alpha)``
     - Average each queue's ``Q`` (register ``DEPTH``) over 5,000 cycles
       after settling, with nothing else in the shared pool.

Two further bounds hold in every build and are checked by assertions in the
design and by top-level tests on the small build:

* A scheduled cell within its reservation that waits in the write pipeline
  for a free page while uncharged pages wait for reclaim is given a page
  within ``4 × RECLAIM_SHARE + 64`` core cycles.
* A flush of ``n`` copies is done within ``4 × n + 32`` core cycles after it
  takes effect, whatever the enqueue and grant traffic. Cycles in which the
  released frames waiting for reclaim are at their mark are not counted,
  because reclaim drains at its own share of link bandwidth.

The time in which reclaim frees a released chain of ``n`` pages has no bound
beyond the ``RECLAIM_SHARE`` slot of each read. Reclaim reads the chain one
link at a time, and each read gets a link slot within ``RECLAIM_SHARE`` cycles
once it is at the head of reclaim's input slot, but the chain also waits for
the chains released before it, and each free waits for its turn among the
allocator's free slots.

Power notes
-----------

Idle data and link banks save power by light sleep and shutdown, as the bank
registers describe. The memory macros of the reference flow have no
light-sleep, shutdown or retention pins, so their wrapper only blocks the
macro's chip enable in light sleep and shutdown, and no SRAM of the
synthesized or routed netlist enters a low-power state. A production mapping
must drive the macro's own sleep and shutdown pins, with a wake time from
light sleep within ``LIGHT_SLEEP_WAKE`` and a power-up time within
``WAKE_LATENCY``. The clock tree saves power where wide registers are
clocked only in the cycles in which they load. A register with a load enable
is placed behind a clock gate, the wrapper ``ism_clock_gate``, with one gate
for each enable, and synthesis maps the wrapper to the library's integrated
clock gate. A register whose load enable is written as a choice of the old
value keeps its value as well, but it is clocked in every cycle.

The table lists the registers of more than 256 bits that change only in some
cycles, with the large build's bit count.

=========================== ================================ ====== ============================== ===========
Unit                        Register                         Bits   Loads when                     Clock gated
=========================== ================================ ====== ============================== ===========
``ism_bank``                Write data, one for all banks    512    A cell write is issued         No
``ism_bank_slice``          Bank read register, one a bank   8,192  The bank's macro returns data  No
``ism_bank_return_group``   Copy of each bank read register, 32,768 The bank returns a read to a   Yes, one
                            16 a group, 4 groups                    port of the group              gate a copy
``ism_bank_return_group``   Port read register, 12           6,144  A read returns to the port     No
=========================== ================================ ====== ============================== ===========

Observation points
------------------

The nets below are internal to ``ism_top``. A bound monitor or a cocotb test
may read them (``dut.<name>`` with ``ism_top`` as the top level). They are for
verification only, are not part of the block's interface, and may change with
the RTL. A handshake in the table is taken at a rising edge where both of its
signals are high.

.. list-table::
   :header-rows: 1
   :widths: 22 28 50

   * - Net
     - Width
     - Meaning
   * - ``bank_write_valid``
     - 1
     - A data write in this cycle. It is always performed.
   * - ``bank_write_page``
     - Page ID
     - Page written
   * - ``read_valid``
     - ``NUM_PORTS``
     - Walker data read request, one bit per egress port
   * - ``read_ready``
     - ``NUM_PORTS``
     - The port's read slot takes the request when high with
       ``read_valid``. The bank grants it one or more cycles later.
   * - ``read_page``
     - ``NUM_PORTS`` × page ID
     - Page read by each port's walker
   * - ``link_access_valid``
     - ``NUM_BANKS``
     - A link memory access in this bank
   * - ``link_access_kind``
     - ``NUM_BANKS`` × 3
     - Kind of that access, codes below
   * - ``alloc_valid``
     - 1
     - One page allocated in this cycle
   * - ``alloc_bank``
     - Bank number
     - Bank of the allocated page
   * - ``alloc_index``
     - ``NUM_BANKS`` × index
     - Index offered by each bank. The allocated page is
       ``{alloc_bank, alloc_index[alloc_bank]}``.
   * - ``free_valid``
     - Free sources
     - Free request per source
   * - ``free_ready``
     - Free sources
     - Free accepted when high with ``free_valid``
   * - ``free_page``
     - Free sources × page ID
     - Page freed by each source
   * - ``free_count``
     - Free page count width
     - Free pages in the whole buffer
   * - ``walk_valid``
     - ``NUM_PORTS``
     - A granted copy handed to a port's walker
   * - ``walk``
     - ``NUM_PORTS`` × 72 (69 in the small build)
     - The granted copy, layout below
   * - ``bank_awake``
     - ``NUM_BANKS``
     - Banks powered (not shut down), waking banks included
   * - ``bank_waking``
     - ``NUM_BANKS``
     - Banks powering up. A waking bank takes no data or link access.
   * - ``bank_draining``
     - ``NUM_BANKS``
     - Banks draining. A draining bank is powered and read, but no page of
       it is allocated.
   * - ``alloc_available``
     - ``NUM_BANKS``
     - Bank can give a page in this cycle
   * - ``alloc_stall``
     - 1
     - A cell waited for a page or a bank slot in this cycle
   * - ``alloc_exhausted``
     - 1
     - No bank of the allocation set (awake, not draining, not rebuilt)
       counts a free page. The cycles with ``alloc_stall`` and this net
       high are the ones that ``STALL_CYCLES`` counts.
   * - ``u_queue.u_frame_state.access_read``
     - 6
     - Read enable of each frame-state macro copy in this cycle, bit 0 to 5:
       the writer's part read by the writer port, the readers' port and the
       grant port, then the readers' part read by the readers' port, the
       writer port and the grant port
   * - ``u_queue.u_frame_state.access_write``
     - 6
     - Write enable of the same copies in this cycle. Each part writes all
       three of its copies at once.

Free sources 0 to ``NUM_PORTS − 1`` are the walkers of those egress ports and
source ``NUM_PORTS`` is reclaim. Further sources may be added above these (for
the leak sweep), so size your monitor from the width of ``free_valid``.
``free_count`` includes pages of shut-down banks, which are all free. Its
value sampled at an edge includes all allocations and frees taken at earlier
edges and none taken at that edge.

``link_access_kind`` codes:

==== ======================= ============================================
Code Name                    Access
==== ======================= ============================================
0    ``LINK_CHAIN_WRITE``    Link of a frame's previous page written
1    ``LINK_WALK_READ``      Walker reads a next pointer
2    ``LINK_RECLAIM_READ``   Reclaim reads a next pointer
3    ``LINK_LIST_PUSH``      Free page pushed on a free list
4    ``LINK_LIST_POP``       Free list popped into a cache
5    ``LINK_NULL_WRITE``     Page leaves the bump region, link made null
6    ``LINK_SCRUB_READ``     Scrubber read, outside the budget
7    ``LINK_SCRUB_WRITE``    Scrubber write-back, outside the budget
==== ======================= ============================================

``walk`` of one port, first field in the most significant bits:

====================== ============ ============ =================================
Field                  Large        Small        Meaning
====================== ============ ============ =================================
``copy.head``          [71:57]      [68:56]      Head page of the frame
``copy.length``        [56:43]      [55:42]      Length in bytes, 0 while unknown
``copy.stream``        [42:31]      [41:30]      Stream ID
``copy.src_port``      [30:27]      [29:27]      Ingress port
``copy.cut_through``   [26]         [26]         Cut-through frame
``copy.shared``        [25]         [25]         Frame has other readers or a writer
``copy.aborted``       [24]         [24]         Copy ends with an abort (writer abort or
                                                 admission refusal)
``copy.cut``           [23]         [23]         Copy refused by admission after its first
                                                 cell, known at the grant
``copy.charged_cells`` [22:14]      [22:14]      Cells charged to the copy's queue, final
                                                 once the copy is not bound
``copy.ingress_cells`` [13:5]       [13:5]       Cells the copy charged to ``I(p)``, final
                                                 once the copy is not bound
``class_id``           [4:2]        [4:2]        Class
``scheduled``          [1]          [1]          Class is scheduled at the grant
``bound``              [0]          [0]          Writer still active at the grant
====================== ============ ============ =================================

There is one ``walk_valid`` pulse per grant, within 2 cycles of it, in grant
order on each port.

Invariants
----------

Three invariants hold at all times. Your testbench checks the first two in
each cycle of each test, and the third in each test that sets reservations.

1. Free plus allocated pages equal ``NUM_PAGES``. The testbench counts
   allocated pages as allocations minus frees taken since reset, and compares
   ``free_count`` plus that number with ``NUM_PAGES``. The only exception is a
   bank whose free list was cut by an uncorrectable pop, until its rebuild
   ends. The design checks the same sum itself (``AUDIT_STATUS``).
2. No page is free and live at once. The testbench keeps the set of allocated
   pages. An allocation of a page in the set, a free of a page not in it, and
   a data write or read of a page that is not in it at that edge are errors.
   A page allocated at an edge is in the set for the data write at the same
   edge. The design also
   refuses double allocation and double free and counts them
   (``PAGE_FAULTS``), which must stay zero in a test without injected faults.
3. Best effort never holds a reserved page. In every cycle, the pages
   charged to the shared pool, the shared parts ``max(Q − R, 0)`` of all
   queues plus the uncharged pages, never exceed ``NUM_PAGES`` minus the sum
   of all reservations. Put the other way, free pages plus uncharged pages
   are never below the reserved pages not yet used, the sum over scheduled
   queues of ``R − min(Q, R)``. The design checks this sum itself in every
   cycle. A testbench that knows ``Q`` and the stored cells of every frame
   from its model can check the weaker consequence that ``NUM_PAGES`` minus
   the stored cells of all frames with a queued copy is at least the reserved
   pages not yet used. While a commit is pending, the reservations in effect
   are the smaller ones given under Settings and commit, and the design's own
   check uses them.

The first two are also proved on the formal build (4 banks of 8 pages) by the
formal target.

Register access
---------------

Registers sit on APB4 with 32-bit data and a 16-bit byte address. Every
register is 32 bits wide and word aligned. All registers live in the core
domain and reach the APB side through a request and acknowledge handshake.

* An access to a mapped register completes with ``PSLVERR`` low after the
  handshake. ``o_pready`` stays low in the meantime, for at most 6 ``i_pclk``
  cycles plus 8 ``i_clk`` cycles, at any ratio of the two clocks from
  ``i_pclk`` at a quarter of ``i_clk`` to ``i_pclk`` at four times ``i_clk``,
  and also for an access that starts in the cycle after the previous one
  completed. A write has taken effect in the core before
  ``o_pready`` rises.
* An access to an unmapped or unaligned address, and any access while the
  core is in reset or initializing, completes with ``PSLVERR`` high in its
  first access cycle, with no wait state. A write
  that ends with ``PSLVERR`` has no effect, and a read returns zero. Near a
  core reset edge the APB side learns of the reset a few cycles late, so an
  access that starts within 4 ``i_pclk`` cycles of the assertion or of the end
  of initialization can end either way. An access that waits for the core
  when the core reset asserts ends with ``PSLVERR``, or normally if the core
  answered first.
* Writes honour ``PSTRB``. A byte lane whose strobe is low is not written, and
  a command or clear bit in that lane has no effect. A write with every strobe
  low changes nothing. A write to a WC register clears the byte lanes whose
  strobe is high, except a 48-bit counter, which any write with a strobe high
  clears whole.
* Reserved bits read as zero and ignore writes. Writes to read-only registers
  are ignored without an error. Write-only registers read as zero.
* ``PPROT`` is ignored.

Every register is cleared by the core reset to the value shown in the tables.
The APB reset clears no register.

Access types used below:

===== ==========================================================================
Type  Meaning
===== ==========================================================================
RW    Read and write
RO    Read only
WO    Write only, command bits act when written with 1 and read as zero
W1C   Read, and a bit written with 1 is cleared
WC    Read, and any write clears the register
===== ==========================================================================

Register map
------------

=================== ==================================================
Offset              Contents
=================== ==================================================
0x0000 to 0x002F    Identification, commit, global status
0x0040 to 0x004B    Interrupts
0x0080 to 0x009F    Link ECC, injection and page faults
0x0100 to 0x01BF    Bank power state and free pages
0x0200 to 0x0217    Leak sweep and audit
0x0280 to 0x0287    Queue flush
0x1000 to 0x13FF    Shadow settings
0x3000 to 0x33FF    Active settings, read only
0x4000 to 0x41FF    Per-port counters, 0x20 per port
0x4400 to 0x45FF    Per-bank counters, 0x20 per bank
0x4600 to 0x467F    Per-link-bank counters, 0x8 per bank
0x8000 to 0xBFFF    Per-queue counters, 0x80 per queue
=================== ==================================================

An address inside these ranges is mapped only where a register is listed. The
blocks of ports, banks and queues are mapped up to ``NUM_PORTS``,
``NUM_BANKS`` and ``NUM_QUEUES`` of the build, and addresses of higher
numbers are unmapped.

Global registers
~~~~~~~~~~~~~~~~

====== =================== ==== =============== ================================
Offset Name                Type Reset           Description
====== =================== ==== =============== ================================
0x0000 ``ID``              RO   0x49534D01      Block identifier and version
0x0004 ``BUILD``           RO   see below       Sizes of the build
0x0008 ``COMMIT``          WO   0               Commit commands
0x000C ``COMMIT_STATUS``   RO   0               Commit progress and result
0x0010 ``STATUS``          RO   0               Datapath status
0x0014 ``FREE_PAGES``      RO   ``NUM_PAGES``   Free pages, [15:0]
0x0018 ``SHARED_USE``      RO   0               Shared use ``U``, [15:0]
0x001C ``UNCHARGED_PAGES`` RO   0               Allocated pages charged to no
                                                queue, [15:0]
0x0020 ``RESERVED_USE``    RO   0               Sum of ``min(Q, R)`` over all
                                                queues, [15:0]
0x0024 ``STALL_CYCLES``    WC   0               Cycles in which a cell waited
                                                because no awake bank had a
                                                free page, saturating
====== =================== ==== =============== ================================

``BUILD`` holds ``NUM_PORTS`` in [7:0], ``NUM_CLASSES`` in [15:8],
``NUM_BANKS`` in [23:16] and the page index width in [31:24]. It reads
0x0B10080C in the large build and 0x0A080806 in the small build.

``COMMIT`` fields:

===== ========== ==============================================================
Bit   Name       Description
===== ========== ==============================================================
0     ``APPLY``  Check the shadow settings and apply them
1     ``CANCEL`` Drop a pending commit, the active settings stay as they are
===== ========== ==============================================================

``COMMIT_STATUS`` fields:

======== ================ =====================================================
Bits     Name             Description
======== ================ =====================================================
0        ``BUSY``         The check of a commit is running
1        ``PENDING``      A checked commit waits for the shared use to fall
2        ``REFUSED``      The last ``APPLY`` was refused, cleared by the next
8        ``R_POOL``       Reservations plus ``S`` plus 512 exceed ``NUM_PAGES``
9        ``R_RESERVE``    A queue of a best-effort class has a reservation
10       ``R_ALPHA``      An alpha shift is outside −6 to 3
11       ``R_PORT``       A maximum length is 0 or a speed code is above 4
12       ``R_POWER``      A power setting is out of range
13       ``R_BUSY``       ``APPLY`` came while a commit was busy or pending
31:16    ``APPLIED``      Number of commits applied since reset, wraps
======== ================ =====================================================

The reason bits 8 to 13 belong to the last refused ``APPLY``. Every reason
that holds is set. They are cleared by the next ``APPLY``.

``STATUS`` fields:

===== ================= ======================================================
Bit   Name              Description
===== ================= ======================================================
0     ``RECLAIM_BUSY``  Reclaim has a chain in progress
1     ``BACKLOG``       The enqueue backlog is above its mark
2     ``EPOCH``         Current epoch
3     ``REBUILD``       A bank's free list is being rebuilt
===== ================= ======================================================

Settings and commit
~~~~~~~~~~~~~~~~~~~

Every setting of admission, ports, power, reclaim and the scrubber has a
shadow copy that software writes and an active copy that the datapath uses.
The shadow copy is at the offset in the table below and the active copy at
that offset plus 0x2000, read only. Both hold the reset values after a core
reset.

Writing ``COMMIT.APPLY`` checks the shadow settings and copies them all to the
active settings at one cell boundary of admission. The check refuses the
commit, with the reason in ``COMMIT_STATUS``, when any of these holds:

* the sum of all reservations plus ``SHARED_SIZE`` plus the commit margin of
  512 pages is above ``NUM_PAGES``,
* a queue of a class that is not scheduled has a reservation above 0,
* an alpha shift is outside −6 to 3,
* a port has a maximum length of 0 or a speed code above 4,
* ``MIN_AWAKE`` is below 2 or above ``NUM_BANKS``, ``DRAIN_MARK`` is not above
  ``WAKE_MARK``, the pressure window is below the pressure limit, or
  ``RECLAIM_SHARE`` is 0.

The commit margin keeps pages free for frames of scheduled queues that are
charged to no queue while they wait for reclaim or the sweep, and for the
cells of shared overshoot that the delayed shared use allows. While a released
frame's pages are outside both the charges and ``U``, at most ``G`` cycles as
given under Pages that no copy pays for, ``U`` is short by those pages.
Admission takes at most one cell a cycle, one page each, so at most ``G``
cells are admitted against the short ``U``, 28 in the large build and 19 in
the small one. The compare's ``U`` can be up to 8 cycles old, which lets up to
8 more cells in. The shared pool can therefore be over ``SHARED_SIZE`` by at
most 36 pages in the large build and 27 in the small one, well within the
margin. Moving a frame's pages from its charges into the gap leaves free plus
uncharged pages unchanged, so only those admitted cells count against the
margin. Note that a scheduled copy within its reservation frees its
reservation when its charges return, so while its pages are in the gap the
unused reservations are larger by those pages and the margin must also hold
them.

A valid commit that lowers neither ``SHARED_SIZE`` nor the reservation of any
queue applies within 256 core cycles of the ``APPLY`` write. A valid commit that
lowers either is held pending (``COMMIT_STATUS.PENDING``) until the shared use,
recomputed with the new reservations, is no more than the new ``SHARED_SIZE``.
The use is recomputed in passes over the queues, one queue a core cycle, and
only a pass that starts after the check can apply the commit, so a commit whose
recomputed use fits from the ``APPLY`` write on also applies within 256 core
cycles. While a commit is pending, the old settings stay active, except that
shared cells are admitted under the smaller of the old and new
``SHARED_SIZE``, and each queue takes reserved cells only below the smaller of
its old and new reservation, so its cells above that count as shared use.
``COMMIT.CANCEL`` drops a pending commit and returns to the old
``SHARED_SIZE`` and reservations. When a commit
applies, ``COMMIT_STATUS.APPLIED`` counts up and the interrupt
``COMMIT_APPLIED`` is set. While a commit is busy or pending, a write to a
shadow setting ends with ``PSLVERR`` and has no effect, and a new ``APPLY`` is
refused with ``R_BUSY``.

Shadow settings
~~~~~~~~~~~~~~~

====================== ========================= ==== =========================
Offset                 Name                      Type Reset (large / small)
====================== ========================= ==== =========================
0x1000 + 4 × class     ``CLASS_PROFILE``         RW   0x00000E03 for classes 6
                                                      and 7, 0x00000E00 for the
                                                      others
0x1020                 ``SHARED_SIZE``           RW   0x7E00 / 0x1E00
0x1024                 ``ENQUEUE_BACKLOG``       RW   0x40
0x1028                 ``RECLAIM_SHARE``         RW   0x08
0x102C                 ``SCRUB_INTERVAL``        RW   0x0400
0x1030                 ``LIGHT_SLEEP_IDLE``      RW   0x0040
0x1034                 ``MIN_AWAKE``             RW   0x02
0x1038                 ``WAKE_MARK``             RW   0x0100
0x103C                 ``DRAIN_MARK``            RW   0x0400 / 0x0200
0x1040                 ``DWELL``                 RW   0x001000
0x1044                 ``WAKE_LATENCY``          RW   0x0080
0x1048                 ``PRESSURE``              RW   0x01000010
0x1080 + 4 × port      ``PORT``                  RW   0x00043FFF
0x10C0 + 4 × port      ``INGRESS_LIMIT``         RW   0x8000 / 0x2000
0x1200 + 4 × queue     ``RESERVATION``           RW   0
====================== ========================= ==== =========================

``CLASS_PROFILE`` fields, one register per class:

====== ================= ======================================================
Bits   Name              Description
====== ================= ======================================================
0      ``SCHEDULED``     Class is scheduled. Out of reset classes 6 and 7 are.
1      ``OVERFLOW``      A scheduled queue above its reservation may use the
                         shared pool. Set out of reset for classes 6 and 7.
7:4    ``GREEN_SHIFT``   ``k`` of the green alpha ``2^k``, two's complement,
                         −6 to 3, reset 0 (alpha 1)
11:8   ``YELLOW_SHIFT``  ``k`` of the yellow alpha, reset −2 (alpha 1/4)
====== ================= ======================================================

The other settings:

========================= ======== =============================================
Register                  Bits     Meaning
========================= ======== =============================================
``SHARED_SIZE``           15:0     Shared pool size ``S`` in pages. Reset is
                                   ``NUM_PAGES`` − 512.
``ENQUEUE_BACKLOG``       7:0      Backlog mark in copies
``RECLAIM_SHARE``         7:0      Reclaim gets at least one link slot in this
                                   many cycles in each bank while its read
                                   waits at the head of its input slot
``SCRUB_INTERVAL``        15:0     Cycles between scrubber reads, 0 stops it
``LIGHT_SLEEP_IDLE``      15:0     Idle cycles before an awake bank enters
                                   light sleep, 0 disables it. Cached free
                                   pages do not keep a bank awake.
``MIN_AWAKE``             4:0      Minimum number of awake banks. Waking and
                                   draining banks count as awake. A commit
                                   that raises it wakes banks, one at a time,
                                   until the count is reached.
``WAKE_MARK``             15:0     Wake the next bank when the free pages of
                                   the awake, non-draining banks fall below
                                   this. It must be at least
                                   0.83 × (``WAKE_LATENCY`` + 32).
``DRAIN_MARK``            15:0     Drain the highest awake bank when the free
                                   pages of the banks below it stay above this
                                   for ``DWELL`` cycles
``DWELL``                 23:0     Cycles of low use before a drain starts
``WAKE_LATENCY``          15:0     Cycles from a wake to the bank's first
                                   access. A waking bank completes its wake
                                   before any bank can start to drain.
``PRESSURE``              15:0     ``LIMIT``: wake a bank when writes waited for
                                   a bank slot in more than this many cycles of
                                   one window. A wait for a bank's light-sleep
                                   wake does not count.
``PRESSURE``              31:16    ``WINDOW``: window length in cycles. A drain
                                   needs every window of the dwell at or below
                                   a quarter of ``LIMIT``.
``PORT``                  13:0     ``MAX_LENGTH``: maximum frame length in bytes
``PORT``                  18:16    ``SPEED``: 0 100 Mb/s, 1 1 Gb/s, 2 2.5 Gb/s,
                                   3 5 Gb/s, 4 10 Gb/s
``INGRESS_LIMIT``         15:0     Limit of ``I(p)`` in cells. The reset value
                                   never limits.
``RESERVATION``           15:0     Reservation ``R`` of the queue in cells
========================= ======== =============================================

Interrupts
~~~~~~~~~~

====== ================ ==== ===== ===========================================
Offset Name             Type Reset Description
====== ================ ==== ===== ===========================================
0x0040 ``IRQ_STATUS``   W1C  0     Events, one bit each, sticky
0x0044 ``IRQ_ENABLE``   RW   0     Enables, same layout
0x0048 ``IRQ_SET``      WO   0     Writing 1 sets the status bit, for test
====== ================ ==== ===== ===========================================

``o_irq`` is high while any bit is set in both ``IRQ_STATUS`` and
``IRQ_ENABLE``. It follows a change of either within 4 core cycles.

===== ========================== ================================================
Bit   Name                       Event
===== ========================== ================================================
0     ``WALK_UNCORRECTABLE``     Double-bit error on a walker's link read
1     ``LIST_UNCORRECTABLE``     Double-bit error on a free-list pop
2     ``RECLAIM_UNCORRECTABLE``  Double-bit error on a reclaim read
3     ``SCRUB_UNCORRECTABLE``    Double-bit error found by the scrubber
4     ``LINK_CORRECTED``         Single-bit link error corrected
5     ``DOUBLE_ALLOC``           Allocation of an allocated page refused
6     ``DOUBLE_FREE``            Free of a free page refused
7     ``AUDIT_MISMATCH``         Page-count audit found a difference
8     ``COMMIT_REFUSED``         A commit was refused
9     ``COMMIT_APPLIED``         A commit was applied
10    ``SWEEP_DONE``             A leak sweep finished
11    ``SWEEP_BLOCKED``          A leak sweep timed out
12    ``FLUSH_DONE``             A queue flush finished
13    ``REBUILD_DONE``           A free-list rebuild finished
14    ``COPY_POOL_EMPTY``        A copy was dropped for lack of a copy entry
15    ``PAGE_STALL``             A cell waited because no awake bank had a page
===== ========================== ================================================

Link ECC and page faults
~~~~~~~~~~~~~~~~~~~~~~~~

====== ======================= ==== ===== =====================================
Offset Name                    Type Reset Description
====== ======================= ==== ===== =====================================
0x0080 ``LINK_CORRECTED``      WC   0     Single-bit errors, saturating
0x0084 ``LINK_UNCORRECTABLE``  WC   0     Double-bit errors of all kinds,
                                          saturating
0x0088 ``LINK_CAPTURE``        WC   0     First link error since cleared
0x008C ``LINK_INJECT``         RW   0     Error injection, for test
0x0090 ``SCRUB_PASSES``        WC   0     Completed scrubber passes
0x0094 ``LIST_CUTS``           WC   0     Free lists cut by an uncorrectable pop
0x0098 ``PAGE_FAULTS``         WC   0     Refused double allocations in
                                          [15:0] and double frees in [31:16],
                                          saturating
0x009C ``PAGE_CAPTURE``        WC   0     First page fault since cleared
====== ======================= ==== ===== =====================================

``LINK_CAPTURE`` holds the page in [15:0], the ``link_access_kind`` code of
the access in [18:16], ``UNCORRECTABLE`` in bit 30 and ``VALID`` in bit 31.
``PAGE_CAPTURE`` holds the page in [15:0], ``FREE`` in bit 30 (1 for a double
free, 0 for a double allocation) and ``VALID`` in bit 31. It keeps the first
fault after it was cleared, however many faults follow and in whatever
cycles, until software clears it. When several faults arrive in one cycle it
takes a double allocation before a double free. Every counter of this table
counts each event, also when several banks or sources report one in the same
cycle, and ``LIST_CUTS`` counts one for each bank whose list is cut.

``LINK_INJECT`` corrupts one stored link entry:

====== ================ ========================================================
Bits   Name             Description
====== ================ ========================================================
15:0   ``PAGE``         Page whose next link write is corrupted
16     ``DOUBLE``       Flip two bits (0 and 1) of the codeword instead of bit 0
17     ``NEXT_CHAIN``   Corrupt the next chain write of any page, ignore ``PAGE``
18     ``NEXT_PUSH``    Corrupt the next free-list push of any page, ignore
                        ``PAGE``
31     ``ARM``          Set by software, cleared by the block once the write
                        has been corrupted
====== ================ ========================================================

With ``PAGE``, the next chain write, free-list push or null write of that page
is corrupted. A scrubber write-back is never corrupted. When several writes
match in one cycle, a chain write is corrupted first, otherwise the free-list
write of the lowest-numbered bank. Only the stored codeword is changed, and
the next write of the entry replaces it. A chain write can wait in its bank's
queue for a few cycles, and ``ARM`` is cleared only once the corrupted
codeword is in the memory. If you clear ``ARM`` yourself before that, a
corruption already picked still takes place.

The scrubber reads one link entry every ``SCRUB_INTERVAL`` cycles, bank by
bank and in each awake bank every entry below the bump pointer. It skips a
draining bank and drops a read that waits for a bank when its drain starts,
so that the bank can be shut down once its pages are free. A read takes
only a cycle in which no other access of the bank is waiting, so it can be
later than the interval, and the next interval counts from the read that was
made. A corrected entry is written back in a later free cycle of its bank. A
pass ends when the scrubber moves from the last bank back to bank 0, which
takes one interval, and then ``SCRUB_PASSES`` counts up. When several banks
report a link error in the same cycle, ``LINK_CAPTURE`` takes the one of the
lowest-numbered bank.

Banks
~~~~~

=============== ===================== ==== ===================== ==============================
Offset          Name                  Type Reset                 Description
=============== ===================== ==== ===================== ==============================
0x0100          ``BANK_AWAKE``        RO   0x3                   Awake banks, one bit each
0x0104          ``BANK_DRAINING``     RO   0                     Draining banks
0x0108          ``BANK_LIGHT_SLEEP``  RO   0                     Banks in light sleep
0x010C          ``BANK_REBUILD``      RO   0                     Banks whose list is rebuilt
0x0110          ``LINK_LIGHT_SLEEP``  RO   0                     Link banks in light sleep
0x0140 + 4 × b  ``BANK_FREE``         RO   ``PAGES_PER_BANK``    Free pages of bank ``b``,
                                                                 [11:0]
=============== ===================== ==== ===================== ==============================

An awake bank enters light sleep after ``LIGHT_SLEEP_IDLE`` cycles with no
read request and no write, also when its cache holds free pages. It leaves
light sleep on the edge after a reason to stay awake: a read that its port's
read slot takes, a write that waited for it, a shutdown, or the setting at 0.
Its macro takes no access in the ``LIGHT_SLEEP_WAKE`` cycles after that edge.
The bank decides each access one cycle before its macro takes it, so a read
that wakes the bank leaves the slot after ``LIGHT_SLEEP_WAKE`` cycles, in the
next cycle at the default of 1.
A bank in light sleep, or in a cycle in which a write it takes would reach the
macro within the wake time, does not raise its write ready. The write path
still ranks it with the ready banks by its cached free pages, and when it ranks
first the write waits for it rather than going to another bank, so the frees
of its pages keep returning to its cache. The power manager raises the write
wait of the banks that hold pages, and the sleeping bank is ready for the write
``LIGHT_SLEEP_WAKE`` cycles after the wait is raised. A write that waits only
for its bank's wake does not count toward the ``PRESSURE`` limit.

Each link bank enters and leaves light sleep by the same rule, counting
cycles with no access of its own, and ``LINK_LIGHT_SLEEP`` shows which link
banks are in light sleep. With ``LIGHT_SLEEP_IDLE`` at 0 neither data nor link
banks ever enter light sleep, and a bank that is in light sleep when the
setting becomes 0 leaves it on the next edge and waits out the wake time like
any other.

A link request wakes its bank in the cycle it arrives, on its way into its
input slot, and a request waiting in a slot keeps its bank awake. The bank's
macro leaves light sleep in that cycle, and the bank one cycle later, when the
slot presents the request. A link bank's macro takes an access in the cycle
of its grant, so the bank grants nothing until it has been out of light sleep
for ``LIGHT_SLEEP_WAKE`` cycles, and light sleep adds ``LIGHT_SLEEP_WAKE - 1``
cycles to a link access that finds its bank asleep (none at the default of 1).
While ``RECLAIM_SHARE`` is 1 (0 acts as 1), each reclaim read is taken into
its slot in its first cycle and granted in the next, or that many cycles later
if its bank was in light sleep, unless its bank is shut down or a write of its
entry is pending. Only the banks that hold reclaim's slotted reads stay awake
for reclaim, and a busy reclaim keeps no other link bank out of light sleep.
A link bank enters light sleep as many cycles after a scrubber write-back as
after any other write.

Leak sweep, audit and flush
~~~~~~~~~~~~~~~~~~~~~~~~~~~

====== =================== ==== ========== =====================================
Offset Name                Type Reset      Description
====== =================== ==== ========== =====================================
0x0200 ``SWEEP_CTRL``      WO   0          Bit 0 ``START`` starts a sweep,
                                           ignored while one runs
0x0204 ``SWEEP_TIMEOUT``   RW   0x00100000 Cycles a sweep waits for the old
                                           epoch's frames, [31:0]
0x0208 ``SWEEP_STATUS``    RO   0          Sweep state, below
0x020C ``AUDIT_STATUS``    W1C  0          Bit 0 ``MISMATCH``, sticky
0x0210 ``AUDIT_ALLOCATED`` RO   0          Pages marked allocated, [15:0]
0x0214 ``SWEEP_AUTO``      RW   0          Bit 0 ``ENABLE``: start a sweep
                                           after a walk stops on an
                                           uncorrectable link
0x0280 ``FLUSH_CTRL``      WO   0          Queue number in [6:0], bit 31
                                           ``START``
0x0284 ``FLUSH_STATUS``    RO   0          Flush state, below
====== =================== ==== ========== =====================================

``SWEEP_STATUS`` holds ``BUSY`` in bit 0, ``DONE`` in bit 1 (the last sweep
finished), ``BLOCKED`` in bit 2 (the last sweep timed out), the current epoch in
bit 3 and the pages freed by the last sweep in [31:16], saturating.

A flush removes all copies that are in the queue when the flush takes effect,
one per cycle, and returns each copy's charges. Copies enqueued later stay in
the queue and can be granted once the flush is done. The flush takes effect
within 16 core cycles of the write. A removal can wait a cycle for a head
fetch, a walker finish, an enqueue or a charge return of another queue, so a
flush of ``n`` copies takes at least ``n`` cycles after it takes effect.
Each removed copy counts in ``FLUSHED`` of its queue, and the interrupt
``FLUSH_DONE`` is raised when the flush ends. A removed copy whose cut-through
writer is still active is cut at admission (see Admission). It is charged for
no cell that admission decides six or more cycles after the removal, and it
returns the cells charged before at the cut. A cut-through copy dropped for
lack of a copy entry, and a copy whose walker ends it while its writer is
still active (a refused copy at its final count, or a broken chain), are
handled the same way, counted from the drop or from the end of the walk. Such
ends are queued and reach admission one per cycle, so a removal, a drop and a
walker's end in the same cycle all take effect. A flush is done within the bound given under Budgets, whatever
the enqueue and grant traffic.

Once a removal or a read of the flushed list has had to wait, the flush takes
a slot of its own in every third cycle until it is done. In the two cycles
before each slot ``o_deq_ready`` is low on every port, and an enqueue that
needs the frame state waits in the cycle before the slot and in the slot
itself. Charges owed by other queues are held in the slot, and the frame
state's readers' port gives the slot to the flush ahead of walker finishes and
dropped copies. Grants and writer ends use ports of their own and never meet
the flush there. While
a flush is held up in this way, grants and such enqueues each keep one cycle
in three, and no grant, enqueue or charge return of another queue can delay a
removal in the flush's own slots.

``FLUSH_STATUS`` holds ``BUSY`` in bit 0, ``REFUSED`` in bit 1 (``START``
while a flush runs, or a queue number not in the build), the queue in [14:8]
and the copies removed by the last flush in [31:16]. Only one flush runs at a
time. A refused ``START`` changes nothing else, and the next accepted one
clears ``REFUSED``.

Counters
~~~~~~~~

Per-queue, per-bank and per-link-bank counters are 48 bits wide and take two
words, the low word at the listed offset and the high word at the offset
plus 4. A read of the low word returns bits [31:0] and copies bits [47:32]
into one holding register of the block. A read of the high word returns that
holding register in [15:0]. Read the high word right after the low word of
the same counter, because the next low-word read replaces the holding
register. A write to the low word clears the counter, and a write to the
high word is ignored. Per-port counters are 32 bits and saturate. A counter
shows an event within 512 core cycles, so read counters after traffic has
been quiet for that long.

Per-port counters, at 0x4000 + 0x20 × port:

====== ======================= ==== ===========================================
Offset Name                    Type Counts
====== ======================= ==== ===========================================
0x00   ``RX_TKEEP_GAP``        WC   Frames discarded for a ``tkeep`` gap
0x04   ``RX_OVER_LENGTH``      WC   Frames discarded for length
0x08   ``RX_ERROR_BIT``        WC   Frames discarded for the error bit
0x0C   ``RX_NO_DESTINATION``   WC   Frames with an empty ``port_map``
0x10   ``TX_ABORTED``          WC   Frames sent with ``abort`` on this egress
                                    port
0x14   ``INGRESS_SHARED``      RO   Current ``I(p)`` of this ingress port
====== ======================= ==== ===========================================

Per-bank counters, at 0x4400 + 0x20 × bank. Each cycle adds one to exactly one
of them.

====== ======================= ==== ===========================================
Offset Name                    Type Cycles in which the bank is
====== ======================= ==== ===========================================
0x00   ``CYCLES_ACTIVE``       WC   Awake and not in light sleep, draining
                                    included
0x08   ``CYCLES_LIGHT_SLEEP``  WC   In light sleep
0x10   ``CYCLES_OFF``          WC   Shut down
0x18   ``CYCLES_WAKING``       WC   Waking up
====== ======================= ==== ===========================================

Per-link-bank counters, at 0x4600 + 0x8 × bank, are kept apart from the data
bank's, because a link bank's light sleep is independent of its data bank's:

====== ============================ ==== ======================================
Offset Name                         Type Cycles in which the link bank is
====== ============================ ==== ======================================
0x00   ``CYCLES_LINK_LIGHT_SLEEP``  WC   In light sleep
====== ============================ ==== ======================================

Per-queue counters, at 0x8000 + 0x80 × queue:

====== ======================= ==== ===========================================
Offset Name                    Type Counts
====== ======================= ==== ===========================================
0x00   ``ADMIT_FRAMES``        WC   Copies whose cells were all admitted
0x08   ``ADMIT_CELLS``         WC   Cells admitted and charged to the queue
0x10   ``DROP_CELLS``          WC   Cells not stored for a refused copy, the
                                    refused cell and every later one. A
                                    cut-through copy that is flushed, dropped
                                    for lack of a copy entry or ended by its
                                    walker while its writer is active also
                                    counts every cell of its frame decided
                                    after its cut reaches admission, stored or
                                    not
0x18   ``DROP_THRESHOLD``      WC   Copies refused by the reservation or the
                                    shared threshold
0x20   ``DROP_INGRESS_LIMIT``  WC   Copies refused by the ingress limit
0x28   ``DROP_BACKLOG``        WC   Copies refused for enqueue backlog
0x30   ``DROP_RED``            WC   Copies of red frames
0x38   ``DROP_COPY_POOL``      WC   Copies dropped for lack of a copy entry
0x40   ``FLUSHED``             WC   Copies removed by a flush
0x48   ``PEAK_DEPTH``          WC   Highest ``Q`` since cleared, in cells
0x50   ``DEPTH``               RO   Current ``Q`` in cells, 32 bits, one word
====== ======================= ==== ===========================================

A copy refused for several reasons counts once, under the first of
``DROP_RED``, ``DROP_BACKLOG``, ``DROP_THRESHOLD`` and ``DROP_INGRESS_LIMIT``.
For a copy of a frame with an ingress error, whether it counts in
``ADMIT_FRAMES``, and whether its bad cell counts in ``ADMIT_CELLS`` and
``PEAK_DEPTH``, is free.
