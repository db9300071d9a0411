Tile NI, AXI side
=================

The AXI side of the tile NI (``ynk_tni_axi``) turns the tile's AXI4 slave
port into M_REQ packets for the eight memory and I/O controllers and turns the
M_RSP packets that come back into R beats and B responses. It sits inside
``ynk_tile_ni``, which owns the output register toward the router, the eject
buffers, the credit counters and the reset handshake. The AXI side is a
pipeline, so you can keep many bursts in flight and many packets outstanding.

.. list-table:: Pipeline
   :header-rows: 1
   :widths: 20 80

   * - Stage
     - Work
   * - intake
     - AW and AR each enter a two-entry queue, so AWREADY and ARREADY come
       straight from flops. Addresses leave in the order they were accepted,
       and a write accepted in the same cycle as a read goes first.
   * - check
     - The burst is checked against the AXI rules, the partition window and
       the enabled controllers. The length of its first packet is worked out
       at the same time, so that the split stage only steps through lines.
   * - split
     - The burst is cut into packets of at most one line.
   * - table
     - Each packet takes a free transaction table entry, unless an ordering
       rule holds it. A read goes straight to the output register when the
       injector is idle.
   * - inject
     - Writes, resends and reads that could not go straight out are picked
       from the table, read from the entry RAM and sent whole.

Responses are written into the entry RAM and returned on R or B in AXI order
per ID.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 25 10 65

   * - Port
     - Dir
     - Meaning
   * - ``clk``, ``rst_n``
     - in
     - Network clock and the combined synchronous reset of the tile NI.
   * - ``coord_x``, ``coord_y``
     - in
     - Own tile coordinates.
   * - ``init_done``
     - in
     - Start-up broadcast complete. Every ready is low while it is low, and
       the ports accept in the first cycle that it is high and the NI is out
       of reset.
   * - ``cfg_route``
     - in
     - Own router's exported bundle. The memory-network bits give the
       lookahead port of the first hop.
   * - ``cfg_part``, ``cfg_win_base``, ``cfg_win_limit``, ``cfg_ctrl_en``
     - in
     - Partition ID, inclusive address window and enabled controllers.
   * - ``cfg_token``
     - in
     - TOKEN register (rate, depth, enable).
   * - ``cfg_timeouts``
     - in
     - TIMEOUTS register. Bits 15:0 are the entry timeout in units of 16
       cycles.
   * - ``cfg_epoch``
     - in
     - Reset epoch of this NI, carried in every tag.
   * - ``cfg_stop_mreq``
     - in
     - Stop starting M_REQ packets, resends included.
   * - ``s_axi_*``
     - in/out
     - AXI4 slave with the signal set of the top level.
   * - ``m_mreq_valid``, ``m_mreq_ready``, ``m_mreq_flit``
     - out
     - M_REQ flits. A packet is presented only when all its flits are in the
       NI, and its flits follow each other without a gap.
   * - ``s_mrsp_valid``, ``s_mrsp_ready``, ``s_mrsp_flit``
     - in
     - M_RSP flits as received. The AXI side never holds them back once its
       ports are open, except for the cycles in which it closes a cut packet.
   * - ``s_mrsp_cut``
     - in
     - The eject stage reports that drain exclude cut the M_RSP packet whose
       flits have all been taken (see the tile NI chapter). The read of that
       packet completes with SLVERR and TRUNCATED is logged.
   * - ``idle_mreq``
     - out
     - No M_REQ packet is partly injected, and either ``cfg_stop_mreq`` is
       set or no request is waiting to be injected. A whole packet loaded in
       the output register but without its head taken is held, not partly
       injected, because the injection stage starts no packet of a stopped
       class.
   * - ``idle_mrsp``
     - out
     - No M_RSP packet is partly received or waiting to be closed.
   * - ``evt_valid``, ``evt_code``, ``evt_data``
     - out
     - One event per cycle (``YNK_EVT_STALE_RSP``, ``YNK_EVT_TRUNCATED``,
       ``YNK_EVT_TNI_TIMEOUT``, in that order of priority).

``idle_mrsp`` does not wait for outstanding requests to be answered, because
the drain stops the target NIs' M_RSP injection first and would otherwise never
see the tile NI idle.

Burst checks
------------

Every burst is checked before any packet is made. A rejected burst is never
forwarded. Its W beats are consumed, and it gets one B or ``len + 1`` R beats
with the error and zero data, in AXI order with the other responses of its ID.

.. list-table::
   :header-rows: 1
   :widths: 70 30

   * - Condition
     - Response
   * - Burst type 3, size above the data width, WRAP with a length other than
       2, 4, 8 or 16 beats or an unaligned address, FIXED longer than 16
       beats, INCR crossing a 4 KB boundary
     - SLVERR
   * - Any byte of the burst outside ``[cfg_win_base, cfg_win_limit]``, or
       any line of it on a controller whose ``cfg_ctrl_en`` bit is clear
     - DECERR

SLVERR wins when both apply. AxLOCK is forwarded and answered like any other
access, so EXOKAY is never returned.

Splitting
---------

A line is two full-size AXI beats (2 × DATA_WIDTH/8 bytes, 64 at full width)
and a data flit carries one half of it. A legal burst becomes packets that
each hold one INCR run of beats inside one line, with the original beat size.
INCR bursts are cut at line boundaries. WRAP bursts are cut at line boundaries
and at the wrap point, in beat order, so a wrapping line fill of two 32-byte
beats from offset 0x20 becomes two one-beat packets to the same line. Every
FIXED beat is a packet of its own. The controllers are interleaved on 64-byte
blocks at every width, so the controller of a packet is
``addr[6 +: log2(NUM_CTRL)]``, and a packet never spans two controllers
because a line is at most 64 bytes.

A write packet carries one data flit for each half of the line that its beats
touch, lower half first, with the bytes at their line positions and the
strobes in the low 2 × DATA_WIDTH/8 bits of the header STRB field. The other
STRB bits are zero. Byte lanes outside a beat's address range are masked,
whatever WSTRB says. Note that WLAST is not used, because the beat counts come
from AWLEN.

Transaction table
-----------------

The table has ``TNI_ENTRIES`` entries, one per packet. The tag of a packet is
its entry index, and the header also carries the entry's generation (advanced
each time the entry is freed) and ``cfg_epoch``. Every entry owns one line in
the entry RAM, which holds write data until the write is acknowledged and read
data until it has been returned on R.

.. list-table:: Entry states
   :header-rows: 1
   :widths: 15 85

   * - State
     - Meaning
   * - FREE
     - Available.
   * - WDATA
     - Write waiting for its W beats (or consuming the beats of a rejected
       write).
   * - PEND
     - Ready to be injected, first time or after a GRANT.
   * - INJ
     - Being read out of the RAM for injection.
   * - SENT
     - In the network, waiting for its response.
   * - HELD
     - Refused with RETRY, waiting for a GRANT from its controller.
   * - RECV
     - Read data arriving.
   * - DONE
     - Response complete, waiting for its turn on R or B.

A response is accepted only for an entry in SENT whose generation matches and
only with the current epoch. Anything else is dropped with its data flits and
logged as ``YNK_EVT_STALE_RSP`` with the tag in the detail field. A response
packet that ends in an error tail completes its entry with SLVERR and logs
``YNK_EVT_TRUNCATED`` with the entry number in the detail field. A stale head
that carries the error tail logs only ``YNK_EVT_STALE_RSP``.

Ordering
--------

Entries of one ID and direction are chained in request order, and an entry
returns its response only after the one before it in the chain has. A burst
split into several packets therefore returns its R beats in order and one B
with the worst response of its packets. A write packet hands its response on
to the next packet of its burst, so it is freed only once that packet has an
entry. Entries of different IDs return in whatever order their responses
arrive, and R beats of different IDs can interleave at packet boundaries.

Two rules hold a packet back before it takes an entry. The packet waits at the
head of the pipeline, so requests behind it wait too.

* A packet whose line has an entry that is not yet DONE waits, so a retry
  cannot reorder accesses to one address.
* A Device packet (AxCACHE[1] = 0) waits while an entry with the same ID and
  direction for the same controller is not yet DONE.

Retry and grant
---------------

A RETRY moves its entry to HELD and appends it to the held list of its
controller. The request and its write data stay in the entry. A GRANT from a
controller (identified by the source coordinates of the M_RSP packet) takes
the oldest entry of that controller's list back to PEND, and it is sent again
with GRANTED = 1. A GRANT with an empty list is ignored, and the target NI
reclaims the entry it reserved.

The injection pick serves entries in PEND that were granted ahead of those
waiting for their first injection. The reservation at the target NI lapses if
the resend arrives too late, so a resend must not queue behind the tile's own
backlog of new requests, which are likely to be refused anyway. Granted entries
are picked round robin, not in the order of their GRANTs. The target NI matches
each resend with the oldest reservation of the tile, whichever entry it
carries, so the order does not change which reservation is used.

Injection stamp
---------------

Every M_REQ header carries in STAMP the network time at which the packet was
loaded into the output register, in ticks of 128 cycles modulo 256. The
routers grade M_REQ heads by the age that the stamp gives (see the router
chapter). The tick is the ``net_tick`` input of the tile NI, which its router
counts from the end of ``rst_n``. It equals the tick in every other router, and
a tile reset does not make the requests look older or younger. A resend with GRANTED = 1
is stamped 128 ticks before the current tick, which puts it in the top grade
at every router, for the reason given above.

The window and the controller enable are checked again whenever a packet is
about to be injected, first time or resend. A packet that now fails completes
with DECERR without being sent.

Timeout
-------

An entry in SENT or HELD for ``cfg_timeouts[15:0] x 16`` cycles or more,
counted from its first injection, completes with SLVERR and logs
``YNK_EVT_TNI_TIMEOUT`` (entry in the detail field, controller number in the
destination field). A held entry leaves its held list at that moment. A zero
timeout disables the check. The send time is kept in units of 16 cycles and
the entries are scanned one per cycle, so with a setting of T an entry expires
between ``16T - 15`` and ``16T + TNI_ENTRIES + 1`` cycles after it was first
sent. A response that arrives later is dropped and logged as stale.

Injection regulator
-------------------

``ynk_tni_regulator`` is a token bucket in units of 1/256 flit. Each cycle it
adds ``cfg_token[15:0]`` up to ``cfg_token[30:16]`` flits, and each injected
request is charged for its request flits and the flits of its response, which
comes to two plus the number of line halves touched for both reads and writes.
A request is injected only while the level is above zero. The charge lands
one cycle after the injection, so the level can go below zero by up to two
charges. The level is clamped to the depth before each refill, so it can pass
the depth by one refill for a cycle. Resends are charged again. With
``cfg_token[31]`` clear the bucket is held full and nothing is throttled.

``cfg_stop_mreq`` stops new packets at packet boundaries. Requests go on
taking entries while injection is stopped and are sent when it resumes.

Latency
-------

A read that finds the injector idle reaches the wrapper's output register four
clock edges after its AR handshake, within the four cycles the specification
allows.

.. list-table::
   :header-rows: 1
   :widths: 15 85

   * - Edge
     - Register loaded
   * - 0
     - AR handshake, intake queue
   * - 1
     - Checked burst
   * - 2
     - First packet of the burst
   * - 3
     - Entry allocated and header in the AXI side's output register
   * - 4
     - Header in the wrapper's output register toward the router

Writes leave after their last W beat of the packet is in the entry RAM, and
packets from the RAM take three more edges than the direct path.

Entry RAM
---------

``ynk_ram_1r1w`` is the RAM wrapper. Read data appears the cycle after the
read and holds until the next read, and a read of the word being written
returns the old data. The wrapper holds a flop array unless the synthesis
define ``YNK_RAM_MACRO`` is set, in which case arrays of more than 4,096 bits
and 64 words are built from the ASAP7 ``fakeregfile_64x64`` macros. The AXI
side uses two banks of ``TNI_ENTRIES`` x (DATA_WIDTH + DATA_WIDTH/8) bits (a
line half and its strobes, 288 bits at full width) and one descriptor RAM. M_RSP data has priority on the write port
over W data, and the read port alternates between R and injection.

Parameters
----------

The line follows DATA_WIDTH, a power of two up to 256, which is tested at 256
and at 64. The widths that change with it are listed below. The header keeps every field
at its place, so FLIT_WIDTH must be at least 192 and at least DATA_WIDTH.
TNI_ENTRIES may be any power of two up to 64, and NUM_CTRL (MESH_Y) a power of
two up to 8. The target NI uses the same line, so both NIs of one mesh must
have the same DATA_WIDTH.

.. list-table::
   :header-rows: 1
   :widths: 52 24 24

   * - Figure
     - DATA_WIDTH 256
     - DATA_WIDTH 64
   * - Bytes per line
     - 64
     - 16
   * - Bytes per data flit and per full-size beat
     - 32
     - 8
   * - Line offset bits of the address
     - 6
     - 4
   * - Lines per 4 KB page
     - 64
     - 256
   * - Largest AxSIZE
     - 5
     - 3
   * - Entry RAM bank width
     - 288
     - 72

Verification
------------

The unit testbench in ``dv/unit/tni_axi`` drives the AXI side with an AXI
master model and answers it with a flit-level controller model. Expected data
comes from the master's own memory model and expected responses from its own
burst rules, and the controller model keeps a separate memory that only the
M_REQ packets change. The controller model checks every packet (format,
route, lookahead port, epoch, window, strobes, stamp) and fails a second
request to a line that is still in flight. The stamp of a first send must be
at most 8 ticks old when the packet arrives, and the stamp of a resend under a
GRANT 128 to 136 ticks. The bound checker ``ynk_tni_axi_chk`` asserts
the AXI and flit handshakes, contiguous M_REQ packets, closed ports in reset
and before start-up, the intake order and the table occupancy.

Run it from the repository root with ``dv/unit/tni_axi/run.sh``. It builds the
testbench three times (64 entries, 16 entries, and 64 entries with the RAM
wrapper on a model of the register-file macro) and runs each on a fixed seed
(``SEED``, default 1). ``make test-tni_axi`` runs these three builds, and
``make test-tni_axi_narrow`` runs the same tests with 8 entries at
DATA_WIDTH 64 and FLIT_WIDTH 192 (``BUILDS=8narrow``). The tests derive their
sizes, line offsets and the addresses of their page, window and controller
crossings from the data width.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Test
     - Checks
   * - latency
     - AR handshake to header, at most four edges
   * - sizes
     - single beats of every size up to the data width, written and read
       back
   * - bursts
     - 4 KB INCR bursts, every WRAP length and size, FIXED, unaligned INCR
   * - errors
     - every SLVERR and DECERR case, nothing forwarded
   * - reorder
     - a slow ID overtaken by fast ones, order within one ID
   * - retry
     - RETRY then GRANT for reads and writes
   * - resend first
     - a GRANT arrives while eight first sends wait at a stalled M_REQ port,
       and the resend must be at most the third packet after the port opens
   * - window resend
     - a held read outside the new window completes with DECERR unsent
   * - window first
     - the window limit lowered 0 to 10 cycles after a read's AR handshake,
       where a read that is not sent must end with DECERR and a sent one
       with its data, and at least one is refused at its first injection
   * - device order
     - Device writes with one ID to one controller, the first refused
   * - same line
     - a read behind a refused write to its line
   * - same cycle
     - a write and a read of one line accepted in one cycle, after a write
       and after a read, where the read must return the new data
   * - timeout
     - lost response gives SLVERR and an event, and the late response is
       dropped while its tag is in use again
   * - held timeout
     - refused requests that are never granted in time expire and are not
       sent on a later GRANT
   * - held expiry
     - the oldest of three held reads to one controller expires at the tail
       and then in the middle of its held list, its timeout event names its
       entry and controller, and the following GRANTs send the others in
       list order
   * - truncated
     - read data closed by an error tail completes with SLVERR and logs one
       TRUNCATED event
   * - truncated head
     - an RDATA head and a WACK head that carry TAIL and ERR complete the
       read and the write with SLVERR and log one TRUNCATED event each, and
       both lines read back afterwards
   * - throughput
     - single-line reads leave one header per cycle
   * - same ID stream
     - 400 short reads and writes on one ID each with fast answers, so
       entries retire in the cycle their successor links to them
   * - split error
     - an error on the first packet of a write reaches its B while the second
       packet waits behind a read of its line
   * - stale epoch
     - a response from another epoch is dropped and logged
   * - stop
     - nothing injected while stopped, ``idle_mreq`` high
   * - stop loaded
     - a read loaded in the output register when the stop arrives, with the
       port stalled, keeps ``idle_mreq`` high and goes out after the stop
   * - regulator
     - 40 reads at 1/4 flit per cycle take at least the bucket's time
   * - backpressure
     - 300 random bursts with gaps and stalls on every channel
   * - random
     - 800 random bursts with retries, controller errors, illegal bursts and
       strobes set outside the beats
   * - retry storm
     - 300 random bursts with half of all first requests refused
   * - reset
     - reset under traffic, then a read as soon as the ports open
   * - reset epoch
     - a response from before a reset, with the tag and generation of a new
       request, is dropped because of its epoch
