Interface
=========

``ynk_noc_top`` has an AXI4 slave and six AXI4-Stream ports for every tile, an
AXI4 master for every controller, and an APB4 slave with an interrupt for
firmware. What a reference model needs is given here, including the packets
that cross the network and the outcome wherever two requests meet on one
address or resource. Names in capitals with the ``YNK_`` prefix are macros of
``rtl/include/ynk_defs.vh`` and, for software, of ``sw/ynk_regs.h``.

Parameters
----------

.. list-table::
   :header-rows: 1
   :widths: 20 10 70

   * - Parameter
     - Default
     - Meaning
   * - ``MESH_X``, ``MESH_Y``
     - 8, 8
     - Mesh size. T = MESH_X × MESH_Y tiles and K = MESH_Y controllers.
   * - ``FLIT_WIDTH``
     - 256
     - Flit payload width. It must hold the largest header payload (192 bits).
   * - ``DATA_WIDTH``
     - 256
     - AXI and AXI4-Stream data width, and the data bits of one data flit.
       A power of two up to 256. The line of the memory network is two data
       flits (2 × DATA_WIDTH/8 bytes, 64 at the default), in both NIs.
   * - ``ADDR_WIDTH``
     - 40
     - AXI address width.
   * - ``AXI_ID_WIDTH``
     - 8
     - ID width of the tile AXI ports.
   * - ``VC_DEPTH``
     - 5
     - Flits per virtual channel.
   * - ``RETRY_DEPTH``
     - 8
     - Retry buffer entries per link direction.
   * - ``TNI_ENTRIES``
     - 64
     - Outstanding packets per tile NI.
   * - ``XNI_ENTRIES``
     - 64
     - Request entries per target NI. XID = log2(XNI_ENTRIES) is the ID width
       of the controller ports.

Ports
-----

Every port is synchronous to the rising edge of ``clk``. Buses of one kind are
flattened, and tile *i* or controller *k* owns bits ``[i*W +: W]`` of a bus of
per-tile width W. Every ready and valid output comes from a register, except
that ``rst_n`` gates the ready and valid outputs of the tile AXI and stream
ports, and the ``m_axi`` ready outputs, in its own cycle, as the Resets rules
need. The path from ``rst_n`` to those outputs is timed in the 40% of the
clock period (833 ps) that the input and output delays leave. The SDC gives
every input and output a maximum external delay of 30% of the clock period
and a minimum of 20 ps, and the logic you connect to the ports must provide
at least that minimum.

Clock, reset and interrupt
~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 22 8 10 60

   * - Port
     - Dir
     - Width
     - Description
   * - ``clk``
     - in
     - 1
     - Network clock, 480 MHz (2.083 ns).
   * - ``rst_n``
     - in
     - 1
     - Block reset, active low, synchronous.
   * - ``tile_rst_n``
     - in
     - T
     - Reset of tile NI *i* alone, active low, synchronous.
   * - ``ctrl_rst_n``
     - in
     - K
     - Reset of target NI *k* and its controller, active low, synchronous.
   * - ``fuse_disable``
     - in
     - T
     - Fuse straps. Tile *i* is fused off when bit *i* is set. The straps
       must be stable from before ``rst_n`` is released until the next
       ``rst_n``.
   * - ``irq``
     - out
     - 1
     - Interrupt, active high, level. It is set while any bit of IRQ_STATUS is
       set and not masked in IRQ_MASK.

Tile AXI4 slave, one per tile
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The tile is the AXI master. Widths are per tile.

.. list-table::
   :header-rows: 1
   :widths: 40 8 52

   * - Port
     - Dir
     - Width
   * - ``s_axi_awvalid``, ``s_axi_awlock``
     - in
     - 1
   * - ``s_axi_awready``
     - out
     - 1
   * - ``s_axi_awid``
     - in
     - AXI_ID_WIDTH
   * - ``s_axi_awaddr``
     - in
     - ADDR_WIDTH
   * - ``s_axi_awlen``
     - in
     - 8
   * - ``s_axi_awsize``, ``s_axi_awprot``
     - in
     - 3
   * - ``s_axi_awburst``
     - in
     - 2
   * - ``s_axi_awcache``, ``s_axi_awqos``, ``s_axi_awregion``
     - in
     - 4
   * - ``s_axi_wvalid``, ``s_axi_wlast``
     - in
     - 1
   * - ``s_axi_wready``
     - out
     - 1
   * - ``s_axi_wdata``
     - in
     - DATA_WIDTH
   * - ``s_axi_wstrb``
     - in
     - DATA_WIDTH/8
   * - ``s_axi_bvalid``
     - out
     - 1
   * - ``s_axi_bready``
     - in
     - 1
   * - ``s_axi_bid``
     - out
     - AXI_ID_WIDTH
   * - ``s_axi_bresp``
     - out
     - 2
   * - ``s_axi_ar*``
     - in/out
     - As the ``s_axi_aw*`` ports, with ``s_axi_arready`` an output.
   * - ``s_axi_rvalid``, ``s_axi_rlast``
     - out
     - 1
   * - ``s_axi_rready``
     - in
     - 1
   * - ``s_axi_rid``
     - out
     - AXI_ID_WIDTH
   * - ``s_axi_rdata``
     - out
     - DATA_WIDTH
   * - ``s_axi_rresp``
     - out
     - 2

Coherence streams, six per tile
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

For each class *c* in ``creq``, ``csnp`` and ``crsp`` a tile has a slave stream
``s_<c>_*`` (tile to network) and a master stream ``m_<c>_*`` (network to
tile), both AXI4-Stream.

.. list-table::
   :header-rows: 1
   :widths: 30 25 45

   * - Signal
     - Width
     - Meaning
   * - ``tvalid``, ``tready``, ``tlast``
     - 1
     - Handshake and last beat of a message.
   * - ``tdata``
     - DATA_WIDTH
     - Message data.
   * - ``tkeep``
     - DATA_WIDTH/8
     - Valid bytes of the beat.
   * - ``tid``
     - 16
     - Transaction ID chosen by the tile.
   * - ``tdest``
     - 6
     - Tile number (y × MESH_X + x).
   * - ``tuser``
     - 16
     - Tile-defined bits. Bits 15 (``YNK_TUSER_ACK``) and 14
       (``YNK_TUSER_ERR``) are reserved.

Controller AXI4 master, one per controller
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The ``m_axi_*`` ports carry the same signals as the tile ports with the
directions reversed, ``XID`` bits of ID, ``ADDR_WIDTH`` bits of address and
``DATA_WIDTH`` bits of data.

APB4 slave
~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 40 8 52

   * - Port
     - Dir
     - Width
   * - ``s_apb_psel``, ``s_apb_penable``, ``s_apb_pwrite``
     - in
     - 1
   * - ``s_apb_paddr``
     - in
     - 20
   * - ``s_apb_pwdata``
     - in
     - 32
   * - ``s_apb_pstrb``
     - in
     - 4
   * - ``s_apb_pprot``
     - in
     - 3, ignored
   * - ``s_apb_pready``, ``s_apb_pslverr``
     - out
     - 1
   * - ``s_apb_prdata``
     - out
     - 32

Resets
------

All three resets are synchronous and active low, and they may change only
as other inputs do, within the input delay of the SDC. ``rst_n`` overrides the
others.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Reset
     - Effect
   * - ``rst_n``
     - Resets every router, NI and configuration node, the fault log, the
       timestamp and every reset epoch (to 0, and no epoch advances when
       ``rst_n`` ends). Every configuration node takes its reset value (see
       the register map). The tile AXI and stream ready, valid and last
       outputs, ``m_axi_bready`` and ``m_axi_rready`` are low in every cycle
       that ``rst_n`` is low. The other ``m_axi`` valid and last outputs,
       ``irq``, ``s_apb_pready`` and ``s_apb_pslverr`` come from registers
       and are low from the first edge at which ``rst_n`` is sampled low.
   * - ``tile_rst_n[i]``
     - Resets tile NI *i* alone. Its AXI and stream ready, valid and last
       outputs are low while it is in reset, and its outstanding transactions,
       held requests and snoops are abandoned without a response. The
       configuration node of tile *i* keeps every register.
   * - ``ctrl_rst_n[k]``
     - Resets target NI *k*. Its ``m_axi`` ready, valid and last outputs are
       low while it is in reset, and its entries, grant state and queued RETRY
       messages are lost. STATUS bit 4 of target NI node *k* reads 1 while it
       is in reset. The testbench resets controller *k* with the same signal.

Cycle 0 is the first rising edge of ``clk`` at which ``rst_n`` is sampled
high. Every ready output and ``s_apb_pready`` are low before cycle 64
(``YNK_INIT_CYCLES``) while the partition member masks are broadcast, so no
transfer completes earlier. At cycle 64 AWREADY, ARREADY and every
``s_<c>_tready`` of every tile NI are high, so a transfer that waits there
completes at cycle 64. By cycle 68 every port accepts transfers, and an APB
transfer that started earlier has completed. Global STATUS bit 0 reads 1 from
cycle 64 on.

NI reset timing
~~~~~~~~~~~~~~~

Each tile has one register that holds its NI in reset. It is set by
``tile_rst_n[i]`` low, by the fuse strap or by an active PART transit-only
bit, and it drives the NI, the L port of its router and STATUS bit 4 of its
node alike, so all three enter and leave the reset on the same edge. Each time
``tile_rst_n[i]`` or the transit-only bit sets it, the reset epoch of the node
advances by one (modulo 16), so a response from before the reset or the
transit-only spell cannot match a new entry. Each target NI has the same
register for ``ctrl_rst_n[k]``, which drives the NI and STATUS bit 4 of its
node. A copy of it beside the router, loaded in the same cycle, drives the M
port, so all three enter and leave the reset on the same edge. The pins are
synchronous, so each register is a single flop and not a synchronizer.

The table counts rising edges of ``clk``. Edge 0 is the first edge at which
the pin is sampled low, and edge R is the first edge at which it is sampled
high again, so a reset pin held low for N cycles gives R = N.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Edge
     - What is seen at the ports
   * - 0
     - The reset register is set. A transfer that completes at this edge was
       taken before the reset, and it is abandoned with the others.
   * - 0 to R
     - Every ready output of the NI is low, so no transfer completes at
       edges 1 to R.
   * - 1
     - The NI takes its reset values, and every valid output of the NI is
       low from here until the reset ends. From this edge on, the router
       takes no flit from the NI and drops every flit it had offered to it.
   * - R
     - The reset register clears. The NI still takes its reset values at
       this edge.
   * - R + 1
     - The first edge at which the NI can complete a transfer. A transfer
       offered in the cycle before it is accepted and completes normally.
       The NI can hold ready low for a few more cycles while it reloads its
       credits, and no maximum is specified for that wait.

A reset of one cycle is enough. After ``rst_n`` the NI reset registers clear at
cycle 0 unless their pins are low, so the NIs leave reset one cycle after the
routers, well inside the broadcast time.

While an NI is in reset, or its tile is fused, its router does the following:

* It closes any packet the NI had partly injected with an error tail, so the
  destination sees a truncated packet.
* It sinks every flit routed to the NI after finishing any packet already
  under way to it, and logs ``YNK_EVT_SINK`` for each sunk packet.
* It clears the member bit it exports, so broadcasts are no longer replicated
  to the tile.

Because the sink finishes the packet that owned the output VC when the reset
began, a packet cut by the reset never reaches the NI without its head, even
when its last flits arrive after the reset ends. The first flit of every
class that reaches the NI after a reset is a head.

A fused tile's NI is held in reset for as long as ``rst_n`` is high. Its
router stays in service for transit.

NI request bundle
~~~~~~~~~~~~~~~~~

The tile NI and the target NI drive the router's L and M inputs inside the
block. Each NI registers a request bundle (``YNK_NQ_W`` = 14 bits, on
``s_l_req`` and ``s_mp_req`` of the router) in the same flop stage as its
output flit and valid, so the router can form the request of a flit that
arrives into an empty VC without decoding it. The valid, the flit and the
bundle leave the NI straight from their flops, with no gate of the NI reset
after them. In the cycle in which the NI enters reset its valid can still be
high, and the router ignores the flit there through its own registered copy
of the NI reset.

.. list-table::
   :header-rows: 1
   :widths: 22 12 66

   * - Field
     - Bits
     - Value
   * - ``YNK_NQ_CLS``
     - 4:0
     - One-hot class of the flit, bit c for class code c. All zero when the
       NI offers no flit.
   * - ``YNK_NQ_PORT``
     - 10:5
     - One-hot output port of the flit at this router, decoded from the
       ``LA_PORT`` field that the NI writes. Bits 0 to 5 stand for N, E, S,
       W, L and M. A port code of 6 or 7 gives all zeros.
   * - ``YNK_NQ_HEAD``
     - 11
     - Head bit of the flit
   * - ``YNK_NQ_TAIL``
     - 12
     - Tail bit of the flit
   * - ``YNK_NQ_BCAST``
     - 13
     - ``BCAST`` bit of the flit

The router reads the bundle only while the valid is high and the NI is not in
reset, and then the bundle must match the flit (``a_l_bundle`` and
``a_mp_bundle`` in the router checker).

Address map
-----------

Memory is interleaved over the K controllers in 64-byte blocks. Controller
k = ``addr[6 +: log2(K)]``, so consecutive 64-byte blocks go to consecutive
controllers. At the default width a block is one line. At a smaller
DATA_WIDTH a block holds several lines of one controller. Each controller sits at a router on the west or east edge and owns
that router's M port.

.. list-table::
   :header-rows: 1
   :widths: 12 14 12 14

   * - k
     - router (x, y)
     - k
     - router (x, y)
   * - 0
     - (0, 1)
     - 4
     - (7, 1)
   * - 1
     - (0, 3)
     - 5
     - (7, 3)
   * - 2
     - (0, 5)
     - 6
     - (7, 5)
   * - 3
     - (0, 7)
     - 7
     - (7, 7)

In general controller k < K/2 is at (0, 2k+1) and k ≥ K/2 at
(MESH_X-1, 2(k-K/2)+1). The address the controller sees is the full AXI
address, not a per-controller offset.

Latency
-------

A flit takes three cycles per hop at zero load. With the network empty, the
header flit of a read from tile (0,0) enters the input register of target NI 7
no more than 50 cycles after the AR handshake. The figure is 7 cycles plus 3 per hop,
which gives 49 cycles at 14 hops. With a free entry in the target NI, ``m_axi_arvalid`` of the controller
rises 4 cycles after the header enters the target NI.

Tile AXI4 slave
---------------

A tile issues AXI4 bursts. The NI checks each burst when it accepts the
address, splits a legal burst into packets of at most one line, and
returns the responses in AXI order per ID. Up to ``TNI_ENTRIES`` packets are
outstanding per tile. When every entry is in use, the NI still takes up to
four addresses of one direction, six in all, into its intake, check and split
stages, and then holds AWREADY and ARREADY low until an entry frees.

Burst checks
~~~~~~~~~~~~

A burst is checked in the order of this table, and the first failing check
decides the response.

.. list-table::
   :header-rows: 1
   :widths: 55 15

   * - Condition
     - Response
   * - AxBURST = 3 (reserved)
     - SLVERR
   * - AxSIZE larger than DATA_WIDTH/8 bytes
     - SLVERR
   * - WRAP with AxLEN not 1, 3, 7 or 15, or AxADDR not aligned to AxSIZE
     - SLVERR
   * - FIXED with AxLEN above 15
     - SLVERR
   * - INCR whose bytes cross a 4 KB boundary
     - SLVERR
   * - any byte of the burst below WIN_BASE or above WIN_LIMIT
     - DECERR
   * - any line of the burst mapped to a controller whose CTRL_EN bit is 0
     - DECERR

The bytes of a burst are, for INCR, from AxADDR to the end of the last beat
(AxADDR aligned down to the size, plus (AxLEN+1) × 2^AxSIZE, minus one), for
WRAP the whole wrap container, and for FIXED the bytes of its one address.
WIN_BASE, WIN_LIMIT and CTRL_EN are the active copies in the tile's own
configuration node.

WREADY can stay low until the address of the burst that the beats belong to
has been accepted, so a tile must not wait for WREADY before it presents the
address.

A rejected burst is never forwarded. A rejected read gets AxLEN+1 R beats with
the error response, zero data and RLAST on the last. A rejected write has its
AxLEN+1 W beats consumed and gets one B with the error response. The NI takes
exactly AxLEN+1 W beats for every accepted write address, in address order,
and does not check WLAST.

AxLOCK = 1 (exclusive) is not supported. Such a burst is handled as a normal
access and answered OKAY, never EXOKAY.

Packets and responses
~~~~~~~~~~~~~~~~~~~~~

A legal burst is cut into packets, each an incrementing run of beats inside one
line with the burst's own AxSIZE. A new packet starts at every line
boundary and, for WRAP, at the wrap point. A FIXED burst is one packet per
beat. Every packet takes one entry. The data of a read packet is returned as R
beats in beat order, and every R beat of a packet carries the packet's RESP.
The B of a write is sent when every packet of the burst has its write ack, with
the worst RESP of them, where worst is the numerically largest code (DECERR
over SLVERR over OKAY).

R and B leave in AXI order per ID. R beats of bursts with different IDs can be
interleaved. RLAST is set on the last beat of each burst.

Device bursts (AxCACHE[1] = 0) are marked Device in their packets. Normal
bursts (AxCACHE[1] = 1) are not.

Token bucket
~~~~~~~~~~~~

When TOKEN bit 31 is set, the tile NI meters its memory requests. Its bucket
level, in 1/256 flit, gains TOKEN[15:0] every cycle and is capped at
TOKEN[30:16] × 256. A request packet can be injected only while the level is
above zero, and its charge (2 flits, plus one for each half of the
line it touches) is then subtracted, which can leave the level negative. Every
injection is charged, resends included. While the bucket is disabled its level
is held at the cap.

Entry timeout
~~~~~~~~~~~~~

An entry that waits for its response, or for a GRANT after RETRY, completes
with SLVERR (read data zero) and logs ``YNK_EVT_TNI_TIMEOUT`` once
T = TIMEOUTS[15:0] has run out. The time counts from the entry's first
injection, and the entry expires between 16T - 15 and 16T + TNI_ENTRIES + 1
cycles after it, because send times are kept in units of 16 cycles and the
entries are scanned one per cycle. A packet that has not been injected yet
does not time out. A value of 0 disables the timeout. A write that
timed out may or may not have been performed. A response that arrives later is
dropped as stale.

In a network without faults the timeout must outlast the longest wait at a
busy controller. Once a controller refuses, each request that meets it costs
it up to about 9 cycles (a refused write passes the target NI's intake twice
with its data, and a refused read needs RETRY, GRANT and its data on M_RSP).
Every free entry can be reserved by a GRANT, so the controller admits up to Q
requests of a partition per round trip T of a GRANT and its resend, where Q is
the smaller of the partition's quota and XNI_ENTRIES. A request can wait for
every other request open at its controller, so with R requests open there the
wait stays below R x max(9, T/Q) cycles plus one round trip, as long as every
resend arrives within the life of its grant.

A resend that arrives after its grant was reclaimed is admitted if the quota
rule allows, and is otherwise refused again. Its tile then waits for another
GRANT, whose life is twice as long (see Quotas and grants). A tile that
resends on every GRANT, in order, and whose round trip stays below 16 x
GRANT_TIMEOUT loses at most four grants between two resets of the target NI. Each loss costs at most one more wait of the bound
above, so no request waits five times that bound. The bound assumes that the
controller answers every request and that the controllers together serve
requests faster than the tiles send them.

The reset value of 16,384 cycles covers about 1,800 requests at one
controller of the 8x8 mesh, whose longest round trip is about 100 cycles
without load. Requests spread by the address interleave stay well inside
this, since 64 tiles with every tile NI entry in use put 512 on each
controller. Firmware that lets more requests meet at one controller, for
example when every tile streams through the lines of one controller, must
raise TIMEOUTS[15:0] to match.

Coherence streams
-----------------

A message on a slave stream is one or two beats, with TLAST on the last. The
NI takes TID, TUSER and TDEST from the first beat. Each beat becomes one data
flit with its TKEEP in the header, except that a first beat with TKEEP all
zero makes a header-only message, which must be a single beat.

.. list-table::
   :header-rows: 1
   :widths: 16 84

   * - Stream
     - Use
   * - ``s_creq``
     - Coherence request to tile TDEST.
   * - ``s_crsp``
     - Coherence response to tile TDEST. With TUSER[15] = 1 it is a snoop
       ack, which must be one header-only beat with TID = the snoop tag as
       delivered and TDEST = the snooper. The data of a longer ack is
       discarded at the snooper.
   * - ``s_csnp``
     - Snoop, delivered to every member of the tile's partition except the
       tile itself. TDEST is ignored.
   * - ``m_creq``
     - Delivered requests. TDEST = source tile. TID, TUSER, TDATA and TKEEP as
       sent.
   * - ``m_crsp``
     - Delivered responses as for ``m_creq``, plus the snoop completions and
       the error messages that the tile's own NI generates. Snoop acks are
       never delivered here.
   * - ``m_csnp``
     - Delivered snoops. TDEST = source tile, TID = the 12-bit snoop tag
       zero-extended, TUSER and data as sent.

A header-only message is delivered as one beat with TKEEP all zero, TDATA
zero and TLAST set.

The NI checks each message when it injects it, against the active member mask
and routing bits of its configuration node. A message is rejected for its
length when it has more than two beats or a header-only first beat is not the
last. A request or response is rejected for its destination when TDEST is not
a member, is the tile itself, or has no route from the tile's router. A
rejected message is consumed and never forwarded. The tile then receives an
error message on ``m_crsp`` (header-only, TUSER[14] = 1, TUSER[15] = 0, other
TUSER bits zero, TID and TDEST of the rejected message), and
``YNK_EVT_MSG_REJECT`` is logged.

A message truncated by a link failure, an NI reset or the drain exclude bit of
the receiving tile's router is delivered as the beats that arrived, followed
by one beat with TKEEP and TDATA zero, TLAST set, and TUSER[14] set on top of
the message's TUSER. ``YNK_EVT_TRUNCATED`` is logged. When the last flit that
arrived is still buffered in the NI at a drain exclude cut, that flit becomes
the error beat and its data is dropped.

Snoops
~~~~~~

The broadcast unit of the tile NI holds up to ``YNK_SNOOP_SLOTS`` (8) snoops in
flight. With all of them in use, ``s_csnp`` takes two more snoops into its
message slots and then stalls until a slot frees. Each snoop gets a tag of
its slot, a 5-bit generation that advances at every use of the slot, and the
NI's reset epoch (``YNK_STAG_*``). The snoop is replicated along the
partition's spanning tree and delivered once to every member except the source.

The unit counts the acks that carry a live tag of the current epoch and
generation. When it has the member count minus one of them, counted from the
active member mask at injection, it sends the completion on the snooper's
``m_crsp``: one header-only beat with TUSER[15] = 1, TUSER[14] = 0, other TUSER
bits zero, TID = the TID the tile gave the snoop and TDEST = its own tile
number. If the snoop timeout (TIMEOUTS[31:16] × 16 cycles from injection, 0
disables it) expires first, the completion is sent with TUSER[14] = 1 and the
slot is freed. A partition of one member completes its snoops without acks.
An ack whose tag is not live, or is of another generation or epoch, is dropped
and logged as ``YNK_EVT_STALE_ACK``. The unit counts acks, not distinct tiles,
so a tile must ack each snoop once.

Target NI and controller port
-----------------------------

A target NI turns every accepted request packet into one INCR burst on
``m_axi``: AxADDR, AxLEN, AxSIZE, AxCACHE, AxPROT, AxQOS and AxREGION from the
header, AxBURST = INCR, AxLOCK = 0 and AxID = the entry index. W beats carry
the bytes of the packet's data flits in the beat's byte lanes, with WSTRB set
only for bytes that are both in the beat and set in the header's STRB. The
controller's R and B become one RDATA or WACK packet per request, whose RESP is
the worst RESP of the request's beats.

A request waits in its entry until every request to the same line that reached
the target NI earlier has its B or its last R, so the controller sees the
requests to one line in arrival order and one at a time. A truncated request
(error tail) is answered with SLVERR and never issued.

Quotas and grants
~~~~~~~~~~~~~~~~~

Each partition p has a quota Q[p] and a reservation S[p] (register QUOTA p),
and U[p] counts the entries that p holds, reserved grants included. Firmware
must keep the sum of the reservations at or below XNI_ENTRIES. A request of
partition p (the PART of its header flit) that does not use a grant is
accepted when all of these hold:

* U[p] is below Q[p].
* U[p] is below S[p], or the sum over every partition q of max(U[q], S[q]) is
  below XNI_ENTRIES (the shared pool has room).
* More entries are free than grants are reserved.
* No tile of partition p is waiting for a grant, so a waiting tile is never
  overtaken by a newcomer of its own partition.

A request that is not accepted is answered with RETRY, and the target NI
counts one waiting request for the requesting tile. When an entry frees, the
target NI picks a partition that is eligible under the same rule and has a
waiting tile, round robin over partitions, then round robin over that
partition's waiting tiles. It reserves an entry for that tile, decrements the
tile's waiting count and sends it a GRANT. The next request from that tile with
GRANTED = 1 takes the reserved entry. Up to XNI_ENTRIES reservations can be
held at once. A tile is not picked twice in a row while another tile of its
partition waits.

A reservation not used within its life is freed and logged as
``YNK_EVT_GRANT_RECLAIM``. The life is GRANT_TIMEOUT x 2^L cycles, where L is
the miss level of the tile (0 to 4). L is 0 after a reset of the target NI, and
every reclaim raises the L of its tile by one, up to 4. The raise also extends
each reservation that the tile still holds to the life of the new L, counted
from the GRANT that made it. A request with GRANTED = 1 takes the oldest
reservation of its tile. One that finds no reservation for its tile (its
reservation was reclaimed, or ``ctrl_rst_n`` cleared it) is accepted
under the first three conditions above, without the fourth, and is otherwise
refused.

The target NI never stops consuming M_REQ for lack of a free entry, because a
request it cannot take is refused at once. It can stall M_REQ only while its
queue of RETRY and GRANT messages is full. A GRANT that waits for room in
that queue goes in before the next refusal, so GRANTs keep leaving while
refused requests arrive back to back. The stall always ends, because a tile NI
always consumes M_RSP (every entry has room for its own response).

A tile NI that gets RETRY keeps the request and its data. At a GRANT it resends
its oldest held request for that controller with GRANTED = 1, ahead of any
request that waits for its first injection. With no request held it ignores
the GRANT.

Packets
-------

Router flit
~~~~~~~~~~~

A router flit is ``YNK_RF_CTRL_W`` (33) control bits followed by the
FLIT_WIDTH-bit payload at ``[YNK_RF_CTRL_W +: FLIT_WIDTH]``. Every flit of a
packet carries the same class and route fields, and routers read them on head
flits only.

.. list-table::
   :header-rows: 1
   :widths: 20 12 68

   * - Field
     - Bits
     - Meaning
   * - CLS
     - 2:0
     - Class: C_REQ 0, C_SNP 1, C_RSP 2, M_REQ 3, M_RSP 4.
   * - HEAD
     - 3
     - First flit of a packet.
   * - TAIL
     - 4
     - Last flit. A head-only packet has HEAD = TAIL = 1.
   * - ERR
     - 5
     - On a tail, the packet was truncated by a router.
   * - DST_X, DST_Y
     - 8:6, 11:9
     - Destination router.
   * - DST_M
     - 12
     - 1 for the target NI on the M port, 0 for the tile NI on the L port.
   * - SRC_X, SRC_Y
     - 15:13, 18:16
     - Source router.
   * - PART
     - 22:19
     - Partition of the source tile.
   * - BCAST
     - 23
     - Snoop broadcast (C_SNP only).
   * - LA_PORT
     - 26:24
     - Output port at the router that receives the flit (ignored when BCAST
       is set).
   * - DST_NUM
     - 32:27
     - Tree number of the destination in a tree-routed partition (C_REQ and
       C_RSP), 0 otherwise. The routing chapter gives its use.

A packet is a head flit and 0, 1 or 2 data flits (``YNK_MAX_PKT_FLITS``). The
link layer adds a valid bit, a heartbeat bit, a 4-bit sequence number and a
CRC-16 on inter-router links (``YNK_LF_*``), and the link chapter defines them.
No link field reaches an NI.

Header payload of memory packets
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Bits are payload bits, so header bit b is router flit bit 33 + b. Unlisted
bits are zero and receivers ignore them.

.. list-table::
   :header-rows: 1
   :widths: 14 10 76

   * - Field
     - Bits
     - Meaning
   * - OP
     - 3:0
     - RD 0, WR 1, RDATA 2, WACK 3, RETRY 4, GRANT 5.
   * - DEVICE
     - 4
     - AxCACHE[1] of the burst was 0.
   * - WRITE
     - 5
     - The request is a write.
   * - TAG
     - 11:6
     - Tile NI entry.
   * - GEN
     - 15:12
     - Generation of the entry, advanced at every reuse.
   * - EPOCH
     - 19:16
     - Reset epoch of the tile NI.
   * - RESP
     - 21:20
     - AXI response of an RDATA or WACK.
   * - LAST
     - 22
     - Always 0.
   * - GRANTED
     - 23
     - The request uses an entry reserved by a GRANT.
   * - SIZE
     - 26:24
     - AxSIZE.
   * - BURST
     - 28:27
     - AxBURST of the original burst.
   * - LEN
     - 39:32
     - Beats in this packet minus one.
   * - CACHE, PROT, QOS, LOCK, REGION
     - 43:40, 46:44, 50:47, 51, 55:52
     - AXI attributes of the burst.
   * - STAMP
     - 63:56
     - Network time when the tile NI loaded the request for injection, in
       ticks of 128 cycles counted from the end of ``rst_n`` and taken
       modulo 256. Routers grade M_REQ heads by it (see the router
       chapter). Zero in M_RSP headers.
   * - ADDR
     - 127:64
     - Address of the first beat of this packet, zero-extended.
   * - STRB
     - 191:128
     - Byte enables of a write, bit i for byte i of the line. Bits at and
       above 2 × DATA_WIDTH/8 are zero.

.. list-table::
   :header-rows: 1
   :widths: 11 11 12 14 28 24

   * - Message
     - Class
     - Data flits
     - Route
     - Header
     - Sent by
   * - RD
     - M_REQ
     - 0
     - tile to M
     - OP to REGION, STAMP, ADDR, GRANTED
     - tile NI
   * - WR
     - M_REQ
     - 1 or 2
     - tile to M
     - as RD, plus STRB
     - tile NI
   * - RDATA
     - M_RSP
     - 1 or 2
     - M to tile
     - OP, TAG, GEN, EPOCH, RESP
     - target NI
   * - WACK
     - M_RSP
     - 0
     - M to tile
     - OP, TAG, GEN, EPOCH, RESP
     - target NI
   * - RETRY
     - M_RSP
     - 0
     - M to tile
     - OP, TAG, GEN, EPOCH of the request
     - target NI
   * - GRANT
     - M_RSP
     - 0
     - M to tile
     - OP only (TAG, GEN and EPOCH zero and ignored)
     - target NI

Requests carry DST = the controller's router with DST_M = 1, SRC = the tile
and PART = the tile's partition. Responses carry DST = the requesting tile with
DST_M = 0, SRC = the controller's router and the request's PART. A response
copies TAG, GEN and EPOCH of its request.

A data flit holds one half of the line (DATA_WIDTH/8 bytes), byte 0 of the
half at payload bits [7:0]. A packet carries the halves that its beats touch, lower half first.
Bytes of a half that the packet does not touch are zero.

Header payload of coherence packets
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 14 10 76

   * - Field
     - Bits
     - Meaning
   * - OP
     - 3:0
     - MSG 0, SNOOP 1, SNOOP_ACK 2.
   * - BEATS
     - 5:4
     - Data flits that follow (0, 1 or 2).
   * - TID
     - 31:16
     - TID of the first beat, or the snoop tag in a snoop.
   * - TUSER
     - 47:32
     - TUSER of the first beat.
   * - TDEST
     - 53:48
     - TDEST of the first beat.
   * - STAMP
     - 63:56
     - Network time in the cycle in which the tile NI loads the header flit
       for injection, in ticks as in the memory header. Routers order snoop
       acquisitions and grade C_RSP heads by it (see the router chapter).
   * - KEEP0, KEEP1
     - 95:64, 127:96
     - TKEEP of data beats 0 and 1, zero when absent.
   * - SNP_TAG
     - 143:128
     - Snoop tag, zero-extended.

.. list-table::
   :header-rows: 1
   :widths: 16 10 10 28 36

   * - Message
     - Class
     - OP
     - Route
     - Notes
   * - request
     - C_REQ
     - MSG
     - DST = TDEST, DST_M = 0
     - Data flit i is TDATA of beat i.
   * - response
     - C_RSP
     - MSG
     - DST = TDEST, DST_M = 0
     - As a request.
   * - snoop
     - C_SNP
     - SNOOP
     - BCAST = 1, DST = SRC
     - TID and SNP_TAG = the snoop tag. TDEST as sent, ignored.
   * - snoop ack
     - C_RSP
     - SNOOP_ACK
     - DST = TDEST, DST_M = 0
     - TID = the snoop tag as delivered, which the snooper matches.
       SNP_TAG zero.

SRC is the sending tile and PART its partition. TDEST 6 bits map to
(x, y) = (TDEST mod MESH_X, TDEST / MESH_X). Snoop completions and error
messages are made by the tile's own NI and never enter the network.

Registers
---------

The APB4 port reaches a global block and one configuration node per router
(with its tile NI) and per target NI. Registers are 32 bits wide. A global
register access takes one wait state. A node access waits for the round trip
through the configuration trees and completes within 32 cycles when no other
tree operation is pending.

.. list-table::
   :header-rows: 1
   :widths: 32 68

   * - PADDR
     - Target
   * - 0x00000 to 0x0003C
     - Global registers.
   * - ``YNK_NODE_BASE`` + n × ``YNK_NODE_STRIDE`` + 4 × r
     - Register r of node n. Nodes 0 to T-1 are router and tile NI nodes (node
       = tile number), 64 + k is target NI k, and 127 writes every router and
       tile NI node at once. Target NI nodes ignore node 127.
   * - same + 0x100 (r + 64)
     - Active copy of shadowed register r, read only.

An access completes with PSLVERR, and a write then has no effect, when PADDR is
not word aligned, a write has PSTRB other than 0xF, the address maps to no
register, a write goes to a read-only register or to an active copy, a read
goes to node 127, or the active copy of a register without a shadow is read.
PSTRB is ignored on reads. A write-only register reads as 0.

Writes to a shadow register change only the shadow copy. A reconfiguration
copies every shadow to its active copy at once. Immediate registers act at
once. Both copies of every register take the reset value at ``rst_n``.

Global registers
~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 20 9 8 63

   * - Register
     - Offset
     - Access
     - Fields
   * - ID
     - 0x00
     - RO
     - 0x594E4B01.
   * - STATUS
     - 0x04
     - RO
     - [0] init done, [1] reconfiguration busy, [2] last reconfiguration
       aborted (set by an abort, cleared by the next commit, valid in the
       first cycle bit 1 reads 0), [7:4] configuration epoch (advanced at
       every commit). Reset 0.
   * - RECONF_CMD
     - 0x08
     - WO
     - Writing [0] = 1 starts a reconfiguration. Ignored while one is busy.
   * - DRAIN_TIMEOUT
     - 0x0C
     - RW
     - [31:0] cycles allowed for each drain step. Reset 1536.
   * - IRQ_STATUS
     - 0x10
     - RO/W1C
     - [0] the log is not empty (follows LOG_COUNT), [1] the log overflowed,
       [2] a reconfiguration ended. Bits 1 and 2 are cleared by writing 1.
   * - IRQ_MASK
     - 0x14
     - RW
     - [2:0], a set bit masks the IRQ_STATUS bit. Reset 0.
   * - LOG_COUNT
     - 0x18
     - RO
     - [5:0] entries in the fault log, 0 to 32.
   * - LOG_OVERFLOW
     - 0x1C
     - RO
     - Events lost because the log was full, since ``rst_n``.
   * - LOG_DATA
     - 0x20
     - RO
     - Oldest entry: [27:24] event code, [23:0] event data. 0 when empty.
   * - LOG_INFO
     - 0x24
     - RO
     - Oldest entry: [31] valid, [30:24] node, [23:0] timestamp. 0 when
       empty.
   * - LOG_POP
     - 0x28
     - WO
     - Any write removes the oldest entry.
   * - RECONF_CYCLES
     - 0x2C
     - RO
     - Cycles from the command to the end of the last reconfiguration.
   * - FUSE_LO, FUSE_HI
     - 0x30, 0x34
     - RO
     - Fuse straps of tiles 0 to 31 and 32 to 63.
   * - TIMESTAMP
     - 0x38
     - RO
     - Free-running cycle count, zero at ``rst_n``.

Router and tile NI node registers
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 15 5 10 42 28

   * - Register
     - r
     - Kind
     - Fields
     - Reset
   * - MEM_ROUTE
     - 0
     - shadow
     - [3:0] C, [11:4] R, [14:12] DRT (routing chapter)
     - XY: C = links that exist, R = 0xCC, DRT = 7
   * - DOM_ROUTE
     - 1
     - shadow
     - as MEM_ROUTE
     - as MEM_ROUTE
   * - PART
     - 2
     - shadow
     - [3:0] partition ID, [4] member, [8:5] tree N, E, S, W, [9] transit
       only
     - ID 0, member = not fused, tree = row 0 and every column, transit only
       = fused
   * - NODE_CTRL
     - 3
     - immediate
     - [0] drain exclude
     - 0
   * - WIN_BASE_LO, WIN_BASE_HI
     - 4, 5
     - shadow
     - window base address [31:0], [ADDR_WIDTH-1:32]
     - 0
   * - WIN_LIMIT_LO, WIN_LIMIT_HI
     - 6, 7
     - shadow
     - last byte of the window, inclusive
     - all ones (0xFFFFFFFF, 0xFF)
   * - CTRL_EN
     - 8
     - shadow
     - [K-1:0] controllers the tile may use
     - all ones
   * - MEMBER_LO, MEMBER_HI
     - 9, 10
     - shadow
     - members of the tile's partition, tiles 0 to 31 and 32 to 63
     - every tile not fused, written in the first 64 cycles
   * - TOKEN
     - 11
     - shadow
     - [15:0] rate (1/256 flit per cycle), [30:16] depth (flits), [31] enable
     - 0
   * - LINK_CFG
     - 12
     - immediate
     - [7:0] error threshold, [15:8] leak period (×16 good flits), [23:16]
       heartbeat timeout (×4 cycles), [31:24] ack timeout (cycles)
     - 8, 64, 64, 32 (0x20404008)
   * - ARB_CFG
     - 13
     - immediate
     - [7:0] age limit (cycles), [15:8] starvation bound (cycles)
     - 64, 16 (0x1040)
   * - TIMEOUTS
     - 14
     - shadow
     - [15:0] entry timeout (×16 cycles), [31:16] snoop timeout (×16 cycles)
     - 1024, 256
   * - STATUS
     - 15
     - RO
     - [3:0] link failed N, E, S, W, [4] NI in reset or fused, [5] fused,
       [10:6] idle per class, [14:11] NI reset epoch
     -
   * - EVENT
     - 16
     - RO, read clears
     - [0] valid, [4:1] code, [28:5] data
     - 0
   * - EVENT_LOST
     - 17
     - RO, read clears
     - [15:0] events lost while one was pending, saturating
     - 0
   * - MRSP_ROUTE
     - 18
     - shadow
     - as MEM_ROUTE, used by M_RSP packets only
     - as MEM_ROUTE
   * - TREE_CTRL
     - 19
     - shadow
     - [0] tree routing on the domain network, [3:1] parent port (7 at the
       root), [9:4] the router's own number
     - 0
   * - TREE_RANGE_NE, TREE_RANGE_SW
     - 20, 21
     - shadow
     - numbers below each mesh port: [5:0] low and [11:6] high bound of N
       (or S), [21:16] low and [27:22] high bound of E (or W). A low bound
       above the high bound is an empty range.
     - 0
   * - TREE_NUM0 to TREE_NUM15
     - 24 to 39
     - shadow
     - tree number of tile 4i + j in byte j of TREE_NUMi, bits [5:0]
     - 0

A node holds one event record. The fault manager reads pending records into
the fault log, so EVENT normally reads 0. A record that you read over APB is
cleared and does not reach the log. A router event waits in its router until
the record is free, with one waiting event per source (port, link and
neighbour), so a link failure and the death of the neighbour behind it are both
logged. A router event that finds its source's waiting place taken, and a tile
NI event that arrives while the record is full or in the same cycle as a router
event, are counted in EVENT_LOST instead.

LINK_CFG and ARB_CFG set the links and arbiters of the node's own router. A
threshold or timeout of 0 disables that check.

Target NI node registers
~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 18 7 12 40 23

   * - Register
     - r
     - Kind
     - Fields
     - Reset
   * - QUOTA0 to QUOTA15
     - 0 to 15
     - shadow
     - [6:0] quota, [14:8] reservation of partition r
     - quota XNI_ENTRIES, reservation 0
   * - GRANT_TIMEOUT
     - 16
     - immediate
     - [15:0] cycles a reserved entry waits for its resend at miss level 0
     - 256
   * - STATUS
     - 17
     - RO
     - [4] NI in reset, [10:6] idle per class (1 for classes it does not
       carry)
     -
   * - EVENT, EVENT_LOST
     - 18, 19
     - RO, read clears
     - as in router nodes
     - 0
   * - NODE_CTRL
     - 20
     - immediate
     - [0] drain exclude
     - 0

Events
~~~~~~

Event data has the fields class [2:0], port [5:3], source tile [11:6],
destination tile [17:12] and detail [23:18] (``YNK_ED_*``). Fields that the
table does not name are zero.

.. list-table::
   :header-rows: 1
   :widths: 6 20 38 36

   * - Code
     - Event
     - Raised when
     - Data
   * - 1
     - PART_DROP
     - a domain head would enter a router of another partition
     - class, input port, source, destination, detail = reason × 8 +
       LA_PORT
   * - 2
     - CONN_DROP
     - a head arrives for a port whose C bit is clear
     - as PART_DROP
   * - 3
     - NOPORT_DROP
     - no port, a U-turn, or a stray body flit (see the routing chapter)
     - as PART_DROP
   * - 4
     - SINK
     - a packet is sunk at an L or M port (NI in reset, fused or drain
       excluded)
     - class, port
   * - 5
     - LINK_FAIL
     - a link is declared failed, logged by the routers at both ends
     - port
   * - 6
     - NBR_DEAD
     - a neighbour's heartbeat stops toggling
     - port
   * - 7
     - STALE_RSP
     - a memory response matches no live entry of the current epoch
     - class M_RSP, port L, source = the controller's router, destination =
       own tile, detail = TAG
   * - 8
     - STALE_ACK
     - a snoop ack matches no live snoop
     - class C_RSP, port L, source = the acking tile, destination = own tile,
       detail = tag slot
   * - 9
     - TNI_TIMEOUT
     - a tile NI entry times out
     - class M_REQ, port L, source = own tile, destination = controller
       number k, detail = TAG
   * - 10
     - MSG_REJECT
     - a coherence message is rejected
     - class, port L, source = own tile, destination = TDEST, detail = 1
       length, 2 destination
   * - 11
     - RECONF_ABORT
     - a drain step timed out (logged with node 127)
     - detail = step - 1
   * - 12
     - TRUNCATED
     - a tile NI receives a coherence packet or a memory response, or a
       target NI a request, that ends with an error tail or is cut by drain
       exclude
     - class, port, source tile
   * - 13
     - GRANT_RECLAIM
     - a reserved entry was not used in time
     - destination = tile
   * - 14
     - DEST_DROP
     - a tree-routed head reaches the router of its destination number, but
       its destination coordinates are not that router's own
     - class, port, source tile, destination tile

The log holds ``YNK_LOG_DEPTH`` (32) entries, each stamped with the low 24
bits of TIMESTAMP when it is written into the log.

Where requests meet
-------------------

.. list-table::
   :header-rows: 1
   :widths: 38 62

   * - Case
     - Outcome
   * - Two tiles write one line.
     - Order free. The target NI issues them in arrival order, one at a
       time, so the line ends as if the packets were applied whole in some
       order. Nothing is promised across lines.
   * - A read and a write from different tiles to one line.
     - Order free. The read returns the line wholly before or wholly after
       the write packet.
   * - One tile, two reads or two writes touching one line, any IDs.
     - Performed in the order of their address handshakes.
   * - One tile, a read and a write touching one line.
     - Performed in the order of their address handshakes. When both are
       accepted in the same cycle, the write is performed first. Either is
       performed whole before the other.
   * - One tile, Device requests with one ID and direction to one
       controller.
     - Performed in AXI order, also when one of them is refused with RETRY,
       because the later one waits until the earlier one completes.
   * - One tile, Normal requests with one ID to different lines.
     - Memory order free. Responses return in AXI order.
   * - Requests with different IDs to different lines.
     - Order free, responses in any order.
   * - Two coherence messages of one class from one tile to one tile.
     - Delivered in the order sent. A snoop reaches every member in the
       order its source sent it. Messages of different classes, or from
       different sources, arrive in any order.
   * - Snoops from several tiles that need one tree port of a router.
     - Order free. The router lets the snoop with the oldest stamp take the
       port first, among those that can take a port in that cycle, so a
       far tile's snoops get the same share of the port as a near tile's.
   * - A request and a reconfiguration.
     - Requests are held at packet boundaries while the sequence runs.
       Window, controller enable and member checks are repeated at every
       injection and resend, so a request that the new configuration
       forbids completes with DECERR (memory) or is rejected (coherence)
       without being sent.
   * - A snoop and a partition change.
     - Every snoop injected before the commit completes before it. A snoop
       injected after the commit is replicated and counted with the new
       membership.
   * - A response and a reset of its tile NI.
     - Flits that reach the NI while it is in reset are sunk and logged as
       SINK. A response from before the reset that arrives later carries
       the old epoch and is dropped as STALE_RSP (STALE_ACK for acks).
   * - Requests from one tile to one line across a reset of that tile NI.
     - The requests sent before the reset are issued before any later one,
       because the target NI orders each line by arrival.
   * - A snoop and a member in reset or fused.
     - No copy is delivered to it, so the snooper's completion carries the
       timeout flag.
   * - Requests to a controller in reset.
     - Sunk at the M port. The tile NI entry times out with SLVERR.
   * - Two partitions at one controller's quota.
     - Each partition is served up to its quota, and its reservation is
       kept for it. Refused requests get RETRY and later a GRANT, round robin
       over partitions, so neither partition can starve the other.
   * - A packet and a link failure.
     - The packet is truncated with an error tail. A truncated memory
       request is answered with SLVERR, a truncated memory response
       completes its entry with SLVERR, and a truncated coherence message
       is delivered with an error beat. Packets that were waiting for the
       link are dropped, and their memory entries time out.
   * - A packet under way to a tile when its router's drain exclude bit is
       set.
     - The router sinks the rest of the packet, also after the bit is
       cleared. The tile NI closes it: a coherence message is delivered with
       an error beat, a read completes with SLVERR, and
       ``YNK_EVT_TRUNCATED`` is logged.
   * - An APB write to a shadow register while a reconfiguration runs.
     - The write changes the shadow only. Whether the running sequence
       commits it depends on whether it completes before the commit, so
       firmware must wait for STATUS bit 1 to clear.
   * - A reconfiguration command while one is busy.
     - Ignored.
   * - Two events at one node in one cycle, or while a record is pending.
     - One is recorded, the others are counted in EVENT_LOST.
