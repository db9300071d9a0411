Tile network interface
======================

The tile network interface (tile NI, ``ynk_tile_ni``) connects one tile to the
L port of its router. It contains the AXI side (``ynk_tni_axi``), three
coherence stream ingresses, three stream egresses, the broadcast and
acknowledgement unit, the injection stage and the eject buffers. The AXI side
is described in the chapter "Tile NI, AXI side".

.. code-block:: text

                 +-------------------- ynk_tile_ni ---------------------+
   AXI4 slave ---+--> ynk_tni_axi ------ M_REQ --+                      |
                 |        ^                      |                      |
   s_creq -------+--> stream_in (C_REQ) ---------+                      |
   s_csnp -------+--> stream_in (C_SNP) ---------+--> inject ---> m_rtr |
   s_crsp -------+--> stream_in (C_RSP) ---------+    (credits,         |
                 |        |  tags   ^ acks            output reg)       |
                 |        +--> bcast +---+                              |
                 |              | completions, rejections               |
                 |              v                                       |
   m_crsp <------+--- stream_out (C_RSP) <--+                           |
   m_csnp <------+--- stream_out (C_SNP) <--+--- eject <------- s_rtr   |
   m_creq <------+--- stream_out (C_REQ) <--+    (5 x VC_DEPTH)         |
                 |    ynk_tni_axi <-- M_RSP -+                          |
                 +------------------------------------------------------+

.. list-table:: Modules
   :header-rows: 1

   * - Module
     - Contents
   * - ``ynk_tile_ni``
     - Reset, instances, local response merge, event merge, idle bits
   * - ``ynk_tni_stream_in``
     - One tile slave stream: two message slots, checks, header and data flits.
       One instance per domain class (``g_dom_in[c].u_stream_in``, c the class code)
   * - ``ynk_tni_stream_out``
     - One tile master stream: flits to beats, snoop ack split, local insertion.
       One instance per domain class (``g_dom_out[c].u_stream_out``)
   * - ``ynk_tni_stream_local``
     - Round robin over rejections and snoop completions
   * - ``ynk_tni_bcast``
     - Eight snoop slots, tags, ack counting, timeout, completions
   * - ``ynk_tni_inject``
     - Class arbiter, credit counters, output register
   * - ``ynk_tni_eject``
     - Eject buffers of VC_DEPTH flits per class, credit return, packets cut
       by drain exclude

Ports
-----

The AXI4 slave ports (``s_axi_*``) are passed to ``ynk_tni_axi`` unchanged.
Every stream port set ``s_<c>_*`` and ``m_<c>_*`` exists for ``c`` in
``creq``, ``csnp`` and ``crsp``.

.. list-table:: Ports of ``ynk_tile_ni``
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``clk``, ``rst_n``
     - in
     - 1
     - Network clock and block reset (active low, synchronous)
   * - ``tile_rst_n``
     - in
     - 1
     - Reset of this NI alone (active low, synchronous)
   * - ``fuse``
     - in
     - 1
     - Tile fused off, holds the NI in reset
   * - ``coord_x``, ``coord_y``
     - in
     - 3
     - Own router position
   * - ``init_done``
     - in
     - 1
     - Member masks broadcast after ``rst_n``, readies stay low until set
   * - ``drain_exclude``
     - in
     - 1
     - Drain exclude bit of the own router's node, seen in the same cycle as
       the router
   * - ``net_tick``
     - in
     - 8
     - Network time of the own router in ticks of 128 cycles, written into
       the STAMP field of every M_REQ and coherence head
   * - ``cfg_route``
     - in
     - 112
     - Exported bundle of the own router, the DOM part or the tree fields
       route the first hop
   * - ``tree_req_tile``, ``tree_rsp_tile``
     - out
     - 6
     - Destination tile of the C_REQ and C_RSP message at the head of its
       queue
   * - ``tree_req_num``, ``tree_rsp_num``
     - in
     - 6
     - Its tree number, from the active table of the own configuration node
   * - ``cfg_part``
     - in
     - 4
     - Partition ID written into every head flit
   * - ``cfg_member``
     - in
     - MESH_X*MESH_Y
     - Partition member mask, bit n for tile n
   * - ``cfg_timeouts``
     - in
     - 32
     - Bits [31:16] give the snoop timeout in units of 16 cycles
   * - ``cfg_epoch``
     - in
     - 4
     - Reset epoch of this NI, placed in every snoop tag
   * - ``cfg_stop``
     - in
     - 5
     - Stop starting packets of a class
   * - ``cfg_win_base``, ``cfg_win_limit``, ``cfg_ctrl_en``, ``cfg_token``
     - in
     -
     - Used by the AXI side only
   * - ``s_<c>_tvalid``, ``s_<c>_tready``, ``s_<c>_tlast``
     - in, out, in
     - 1
     - Tile to NI stream handshake
   * - ``s_<c>_tdata``, ``s_<c>_tkeep``
     - in
     - DATA_WIDTH, DATA_WIDTH/8
     - Beat data and byte enables
   * - ``s_<c>_tid``, ``s_<c>_tdest``, ``s_<c>_tuser``
     - in
     - 16, 6, 16
     - Taken from the first beat of a message
   * - ``m_<c>_*``
     - out
     - as above
     - NI to tile stream, ``m_<c>_tready`` is an input
   * - ``m_rtr_valid``, ``m_rtr_flit``
     - out
     - 1, 33+FLIT_WIDTH
     - Injection output register, feeds the router's SA stage
   * - ``s_rtr_credit``
     - in
     - 5
     - One pulse per slot freed in the router's L input VC
   * - ``s_rtr_valid``, ``s_rtr_flit``
     - in
     - 1, 33+FLIT_WIDTH
     - Router's L output register
   * - ``m_rtr_credit``
     - out
     - 5
     - One pulse per flit read from an eject buffer
   * - ``ni_reset``
     - out
     - 1
     - NI in reset or fused, to the router's ``l_ni_reset``
   * - ``rtr_rx_empty``
     - in
     - 1
     - Router's L input VCs hold no flit from this NI
   * - ``idle``
     - out
     - 5
     - Nothing of the class in flight for the drain, per class
   * - ``evt_valid``, ``evt_code``, ``evt_data``
     - out
     - 1, 4, 24
     - One event per cycle, registered
   * - ``evt_lost``
     - out
     - 1
     - Two or more events fired in one cycle and only one was kept

Sending coherence messages
--------------------------

A tile sends a coherence message as one or two beats on ``s_creq``,
``s_csnp`` or ``s_crsp``, with TLAST on the last beat. Each ingress has two
message slots, so one message can fill while the other is injected. A beat is
accepted when the NI is out of reset, ``init_done`` is set and the slot being
filled is free. The first beat's TID, TDEST, TUSER and TKEEP are kept with the
message, and each data beat is kept with its TKEEP. A message whose first beat
has TKEEP all zero is header only and has no data flit.

A message is injected only after its TLAST beat is in the slot, so a packet
never waits for its tile in the network. When the message reaches the head of
its ingress, it is checked against the active configuration and turned into a
packet of a head flit and one data flit per data beat. The route fields of
every flit are filled in as follows.

.. list-table:: Route fields of a tile packet
   :header-rows: 1

   * - Field
     - C_REQ and C_RSP
     - C_SNP
   * - CLS
     - class of the ingress
     - C_SNP
   * - DST_X, DST_Y
     - TDEST modulo MESH_X, TDEST divided by MESH_X
     - own position
   * - SRC_X, SRC_Y
     - own position
     - own position
   * - PART
     - ``cfg_part``
     - ``cfg_part``
   * - BCAST
     - 0
     - 1
   * - LA_PORT
     - ``ynk_lbdr`` at the own router with the DOM bundle of ``cfg_route``,
       or ``ynk_tree_route`` with its tree fields when TMODE is set
     - NONE
   * - DST_NUM
     - the destination's tree number when TMODE is set, else 0
     - 0

The head flit payload uses the coherence header layout of the shared
definitions (``YNK_HC_*``).

.. list-table:: Coherence header payload
   :header-rows: 1

   * - Field
     - Value
   * - OP
     - MSG, SNOOP_ACK for a C_RSP message with TUSER[15] set, SNOOP for C_SNP
   * - BEATS
     - Number of data flits (0, 1 or 2)
   * - TID
     - TID of the first beat, or the snoop tag for C_SNP
   * - TUSER, TDEST
     - As sent on the first beat
   * - STAMP
     - ``net_tick`` in the cycle in which the head is loaded into the
       injection output register
   * - KEEP0, KEEP1
     - TKEEP of the first and second data beat, zero when absent
   * - SNP_TAG
     - Snoop tag, C_SNP only

The first-hop port and the destination checks of both slots are evaluated
every cycle against the active configuration and registered, so a message
held across a reconfiguration goes out with the new routing bits. The checks
decide only when the message's head is loaded. A message whose head has left
is sent to its tail even if its destination loses its first-hop port in the
meantime, for example when a link fails, and the router sinks what it can no
longer forward. A change of
``cfg_route`` or ``cfg_member`` takes effect one cycle later, which is well
inside the time the reconfiguration sequence holds the stop after a commit.
Under tree routing the destination's number is not registered. It is looked
up in the node's active table, and the first-hop port computed from it, in
the cycle the head is loaded into the injection output register, so a message
held across a renumbering leaves with its new number.
The stamp is taken in the same cycle, so a message held by a stop or by
back-pressure ages only from the cycle in which it enters the network.
A data flit carries its beat's TDATA in payload bits [DATA_WIDTH-1:0].

Receiving coherence messages
----------------------------

Flits from the router enter the eject buffer of their class. Each egress reads
its buffer and drives its tile master stream through an output register. A
head flit with data is kept and produces no beat. Each data flit becomes one
beat with the TKEEP from the head, and TLAST is set on the tail. A header-only
packet becomes a single beat with TKEEP zero and TLAST set. Every beat carries
TDEST set to the source tile (SRC_Y times MESH_X plus SRC_X), and TID and
TUSER from the head. A snoop is delivered with TID set to its 12-bit tag,
zero-extended.

A C_RSP head with OP SNOOP_ACK is a snoop acknowledgement. It goes to the
broadcast unit and never to the tile, and any data flits that follow it are
dropped.

The C_RSP master also carries messages made inside the NI (snoop completions
and rejections). They are single beats with TKEEP zero and TLAST set, and
they are inserted only between network messages, alternating with them when
both wait. The local message goes first only when the message delivered last
to the tile came from the network, and after a reset the network message goes
first.

Snoops and acknowledgements
---------------------------

A snoop from ``s_csnp`` takes a slot in the broadcast unit when its head flit
is injected. The unit has eight slots, and a ninth snoop waits at the head of
the ingress until a slot is free. Each snoop gets a 12-bit tag.

.. list-table:: Snoop tag
   :header-rows: 1

   * - Bits
     - Field
   * - [2:0]
     - Slot
   * - [7:3]
     - Generation of the slot, advanced each time the slot is freed
   * - [11:8]
     - ``cfg_epoch`` when the snoop was issued

The number of acks expected is the number of bits set in ``cfg_member``
other than the own tile, taken when the snoop's head is injected. It is
computed in two registered steps, so it follows ``cfg_member`` two cycles
later. The member mask changes only while C_SNP is stopped and drained, and
the reconfiguration sequence holds the stop for longer than that after a
commit. A snoop held by the stop across a commit is therefore counted against
the new mask, and a snoop already injected keeps its count when the mask
changes under it. A snoop issued when no other tile is a member is not
injected and completes at once.

Every tile that receives the snoop answers with a one-beat, header-only C_RSP
message with TUSER[15] set, TDEST set to the snooper and TID set to the tag as
delivered. The snooper's broadcast unit counts an ack when the tag's bits
[15:12] are zero, its slot is waiting, its generation matches the slot and its
epoch equals ``cfg_epoch``. When every expected ack has arrived, the unit
returns a completion on ``m_crsp``.

.. list-table:: Messages made by the NI on ``m_crsp``
   :header-rows: 1

   * - Message
     - TID
     - TDEST
     - TUSER
   * - Snoop completion
     - TID the tile gave the snoop
     - own tile
     - 0x8000
   * - Snoop completion after timeout
     - TID the tile gave the snoop
     - own tile
     - 0xC000
   * - Rejection
     - TID of the rejected message
     - TDEST of the rejected message
     - 0x4000

Injection and ejection
----------------------

The injection stage takes the flit streams of the five classes (C_REQ, C_SNP
and C_RSP from the ingresses, M_REQ from the AXI side, M_RSP unused). A class
may send when it has a flit, a credit, and either an open packet or no stop.
A round-robin arbiter picks one class per cycle, so classes interleave flit by
flit while each class's packets stay whole. The winner is loaded into the
output register, which drives ``m_rtr_valid`` and ``m_rtr_flit`` directly.
Each class has a credit counter of VC_DEPTH.

The eject buffers hold VC_DEPTH flits for each of C_REQ, C_SNP, C_RSP and
M_RSP. Each flit read by an egress or by the AXI side returns one credit on
``m_rtr_credit`` in the next cycle. The tile never receives M_REQ, so that
class has no buffer, and a stray M_REQ flit is dropped with its credit
returned.

Special cases
-------------

Rejected messages
~~~~~~~~~~~~~~~~~

A message that fails a check is consumed, never injected, answered with a
rejection on ``m_crsp`` and logged as MSG_REJECT. The length checks apply to
all three ingresses and the destination checks to C_REQ and C_RSP only.

.. list-table:: Rejection reasons
   :header-rows: 1

   * - Reason
     - DETAIL bit
   * - More than two beats
     - 0
   * - Header only (first TKEEP zero) with a second beat
     - 0
   * - Destination not set in ``cfg_member``
     - 1
   * - Destination is the own tile
     - 1
   * - No first-hop port permitted by the DOM bundle (LBDR only, under tree
       routing the router drops it)
     - 1

A beat after the second one is accepted and dropped, so the whole message is
consumed before its rejection is sent.

Snoop timeout and stale acks
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each slot counts cycles from the injection of its snoop. When the count
reaches ``cfg_timeouts[31:16]`` times 16 before every ack has arrived, the
slot completes with TUSER[14] set. If the last ack arrives in the same cycle
as the timeout, the snoop completes without the flag. An ack that does not
match a waiting slot is dropped and logged as STALE_ACK. That includes every
ack that arrives after its snoop has timed out or completed, and every ack
from before an NI reset, because the reset advances ``cfg_epoch``.

Truncated packets
~~~~~~~~~~~~~~~~~

A flit with ERR set closes the message. The egress sends a last beat with
TKEEP and TDATA zero and TUSER[14] set, and logs TRUNCATED. A snoop ack or an
ack's data that is truncated is dropped, and it is still logged.

Packets cut by drain exclude
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

While ``drain_exclude`` is set, the router sinks every flit it grants toward
the L port, and it goes on sinking the rest of any packet that was under way
to the NI when the bit was set. Such a packet never gets its tail. The NI
closes it as a truncated packet, so the tile always sees whole messages and
every memory transaction completes.

The eject stage follows, per class, whether a packet is open at its input.
Two cycles after ``drain_exclude`` is set (the router's latency from grant to
the NI input), no more flits can arrive, and a class that is still open has
been cut. If flits of the cut packet are still in the eject buffer, the last
of them gets TAIL and ERR set in place, and the reader handles it as any
truncated packet. If the reader has already taken every flit of it, the eject
stage asks the reader to close the packet:

* A stream egress sends one last beat with TKEEP and TDATA zero, TUSER[14]
  set and TID and TDEST of the message, ahead of any later beat, and logs
  TRUNCATED. A cut snoop ack only ends, and is logged.
* The AXI side completes the read whose data was cut with SLVERR for its
  missing beats, and logs TRUNCATED with the entry number in the detail
  field. It takes no M_RSP flit until the close is done.

The cut packet's data beats already delivered stay delivered, so the tile
must treat a message that ends with TUSER[14] as lost, as it does for any
truncated packet.

Stopping a class
~~~~~~~~~~~~~~~~

When ``cfg_stop`` has a bit set, no new packet of that class starts. A packet
already started is sent to its tail. A message held by the stop is neither
injected nor rejected until the stop is cleared, and the tile can keep filling
the free slot. The ``idle`` bit of a class is set when no packet of the class
is partly injected and, unless the class is stopped, no message of the class
waits to be injected. A packet is partly injected from the cycle its head wins
the injection arbiter until its tail has left the output register. A stopped
class therefore reads idle while whole messages, AXI requests and resends of
it wait in the NI, because none of their flits is in the network, and the
drain can finish under load. For C_SNP the bit is also clear while any snoop
slot waits for acks. The M_REQ and M_RSP bits come from the AXI side, with the
same rule.

Reset and fuse
~~~~~~~~~~~~~~

The NI is in reset while ``rst_n`` or ``tile_rst_n`` is low or ``fuse`` is
high, and ``ni_reset`` tells the router. In reset every ready is low,
``m_rtr_valid``, every ``m_<c>_tvalid`` and ``m_<c>_tlast`` and the AXI BVALID,
RVALID and RLAST are held low in the same cycle, and all slots, buffers and
counters are cleared. The AXI side masks its own AWREADY, WREADY, ARREADY,
BVALID and RVALID with the reset, because they come from registers that keep
their value in the first reset cycle. RLAST is read from the R queue storage,
which has no reset, so it is masked by RVALID as well. Every port accepts in the first cycle that the NI is out of reset
with ``init_done`` set, on the AXI side as on the streams. After ``rst_n`` that
is cycle 64. The NI's ``tile_rst_n`` input comes from the tile's NI reset
register, so after the ``tile_rst_n`` pin of the block it is the cycle after
the first one with the pin high (edge R + 1 of the reset table in the
interface chapter).

The credit counters start at zero. After the reset ends they ignore credit
returns until ``rtr_rx_empty`` is high, because those returns belong to flits
sent before the reset. In the first cycle with ``rtr_rx_empty`` high every
counter is loaded with VC_DEPTH. The eject buffers return no credit for flits
dropped by the reset, because the router reloads its own counters toward the
NI when ``ni_reset`` is asserted.

Events
------

The NI reports at most one event per cycle. When several parts report in one
cycle, the AXI side wins, then the ingresses, the broadcast unit and the
egresses in that order, and ``evt_lost`` is set.

.. list-table:: Stream events
   :header-rows: 1

   * - Code
     - CLS
     - SRC
     - DST
     - DETAIL
   * - MSG_REJECT
     - class of the ingress
     - own tile
     - TDEST
     - bit 0 length, bit 1 destination
   * - STALE_ACK
     - C_RSP
     - tile that sent the ack
     - own tile
     - slot of the tag
   * - TRUNCATED
     - class of the packet
     - source tile
     - own tile
     - 0

The PORT field is L in every stream event.

Parameters and limits
---------------------

MESH_X and MESH_Y must be powers of two, because a tile number is split into
its coordinates by bit selection. DATA_WIDTH must be at most 256, since the
head flit holds 32 TKEEP bits per beat, and FLIT_WIDTH must be at least the
larger of DATA_WIDTH and the 144 bits of the coherence header. VC_DEPTH must
be at least 2. The AXI side takes its line from DATA_WIDTH and needs
FLIT_WIDTH of at least 192 for the memory header (see the AXI chapter). The
reduced configuration of the layout has DATA_WIDTH 64, FLIT_WIDTH 192,
TNI_ENTRIES 8 and VC_DEPTH 2, with the same logic as at full size.

Verification
------------

The unit testbench in ``dv/unit/tni`` drives a whole ``ynk_tile_ni`` with the
real AXI side. A flit-level router model on the L port holds the NI's
injected flits in VC_DEPTH-deep VCs, returns credits as it drains them and
reports ``rtr_rx_empty``, and it sends packets to the NI against its own
credit counters. It drives ``net_tick`` from a counter of its own that, like
the router's, starts at the end of ``rst_n``, and it checks the STAMP of every
coherence head against that count. The head reaches the model at most two
cycles after it is loaded, so the stamp must be the tick of the present cycle
or of two cycles before. Bus-functional models drive the three slave streams
and take the three master streams with random back-pressure. Expected flits, beats and
local messages come from reference functions in the testbench that follow the
field layouts and the LBDR equations, not from the RTL. The bound checker
``ynk_tile_ni_chk`` runs in every test, and the event fields are checked for
one rejection of each kind, a stale ack and a truncation.

You run it with ``make test-tni`` at full size and with ``make
test-tni_narrow`` at DATA_WIDTH 64 and FLIT_WIDTH 192 (defines
``TB_DATA_WIDTH`` and ``TB_FLIT_WIDTH``), where each beat has 8 TKEEP bits.

At full size the same tests also pass when every flop starts from a random
value. Build with ``--x-assign unique --x-initial unique`` and run with
``+verilator+rand+reset+2``. The narrow build has not been run that way.

.. list-table:: Tests
   :header-rows: 1

   * - Test
     - What it checks
   * - local order
     - The first network and local C_RSP messages after reset meet at a
       message boundary, and the network message goes first
   * - unicast
     - One-beat, two-beat and header-only C_REQ and C_RSP messages become the
       expected packets
   * - delivery
     - Packets of the three classes become the expected beats, TDEST = source
   * - rejection
     - Non-member, own-tile, three-beat, four-beat and two-beat header-only
       messages are rejected and logged, a good message after them passes
   * - long rejection
     - A five-beat C_REQ, a six-beat C_SNP and an eight-beat C_RSP are
       each rejected with one MSG_REJECT (DETAIL bit 0, DST = TDEST), and a
       good message behind each is injected whole
   * - snoop broadcast
     - Twelve snoops, eight slots, acks from every member, completions
   * - snoop timeout
     - Missing acks give a flagged completion no earlier than the timeout,
       later acks are logged as stale
   * - stale acks
     - Wrong generation, wrong epoch and nonzero upper TID bits are dropped
       and logged
   * - truncated packets
     - An ERR tail closes the message with TUSER[14] and is logged
   * - event lost
     - Two truncations in one cycle keep one event and raise ``evt_lost``
   * - throughput
     - Back-to-back messages of two classes inject one flit per cycle
   * - back-pressure
     - 1,500 mixed messages, snoops acked as they appear, with random valid,
       ready and credit stalls
   * - eject pressure
     - Eject buffers stay full behind a slow tile without loss
   * - stop
     - A stop set just after a head finishes that packet and starts no other,
       the class reads idle while messages are held
   * - stop of C_SNP and C_RSP
     - Snoops and responses wait while stopped, with both classes idle, and
       complete after the stop is cleared
   * - second route bundle
     - First-hop port from a bundle with the other turn bits
   * - no first-hop port
     - With the east link closed, east members are rejected
   * - link cut under a message
     - The east link closes after a message's head and first data flit have
       left. The message leaves whole, with the first-hop port of the new
       bits in its tail, a later message east is rejected and one west goes
       out
   * - one-tile partition
     - A snoop with no other member completes without a flit
   * - snoop across a repartition
     - A snoop injected before the member mask shrinks completes only with
       the last ack of its old members, and a snoop held by the stop across
       the change completes with the last ack of the new members
   * - tile reset
     - Reset in mid-traffic, readies low, a beat taken in the first cycle
       after it, no injection before ``rtr_rx_empty``
   * - reset with a snoop out
     - After a tile reset and an epoch change, acks for the old snoop are
       stale even when the new snoop reuses its slot and generation
   * - credit reload
     - Credits returned for flits from before a reset are ignored, the
       reload gives exactly VC_DEPTH
   * - fuse
     - A fused NI is held in reset and reads idle
   * - drain exclude
     - A packet cut by drain exclude, with its last flit still buffered and
       with every flit already read, ends with one error beat and is logged
   * - block reset
     - ``rst_n`` in mid-traffic, readies low until ``init_done``, a beat taken
       in the first cycle after it, then traffic resumes

.. list-table:: Bound checker properties
   :header-rows: 1

   * - Property
     - Statement
   * - No ready in reset
     - Every stream ready and the AXI AW, W and AR readies are low while the
       NI is in reset
   * - Nothing offered in reset
     - ``m_rtr_valid`` and every master TVALID are low while in reset
   * - Master hold
     - A stalled master beat keeps TVALID and its fields
   * - Credit bound
     - The mirrored credit count of a class never exceeds VC_DEPTH
   * - Credit use
     - A flit leaves only with a mirrored credit and after the reload
   * - Eject bound
     - Flits received minus credits returned never exceed VC_DEPTH
   * - Eject reads
     - Flits held never exceed VC_DEPTH, and a credit follows a read
   * - Contiguous packets
     - Per class, a head follows a tail and a non-head follows a non-tail
   * - Stop boundary
     - No head of a class leaves in the cycle after its stop was set
