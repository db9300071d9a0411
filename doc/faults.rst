Faults
======

The network keeps every flit intact across bit errors, takes a failing link or
a dead router out of service without stopping the rest of the chip, and keeps a
fused tile's router in service for transit. Every fault is recorded in a fault
log that firmware reads over APB, with an interrupt.

Link errors
-----------

Every inter-router link direction carries a CRC-16 and a sequence number on
each flit, and the receiver returns a sideband word every cycle with its last
accepted sequence number, a nack toggle and sequence, its credit counts, its
router heartbeat bit and a failure bit, protected by a CRC-8. The transmitter
keeps every flit in its retry buffer until it is acknowledged and replays from
the nacked flit (go-back-N). The link chapter gives the formats and timing.

The receiver accepts a flit only with a good CRC and the expected sequence
number. A bad CRC or a sequence gap (a flit ahead of the expected one) starts
an error episode. The receiver nacks once and drops every flit until the
expected one arrives intact. A flit with a good CRC whose sequence number is
behind the expected one is a copy of a flit already accepted and is discarded
silently, so a replay that overlaps what was already received never starts a
new episode. The transmitter ignores a nack whose sequence number is already
acknowledged, and it replays from the oldest unacknowledged flit when no
acknowledgement advances for the ack timeout of LINK_CFG.

Link failure
------------

Each receiver keeps a leaky error count. It adds one per error episode and
subtracts one for every LINK_CFG leak period × 16 good flits. The link is
declared failed when the count reaches the LINK_CFG error threshold, or when no
word with a good CRC arrives within the LINK_CFG heartbeat timeout × 4 cycles.
An idle transmitter sends a heartbeat flit every 64 cycles (``YNK_HB_PERIOD``),
so a healthy idle link never times out.

A failed link is taken out at both ends at once, because the receiver sets the
failure bit of its sideband word:

* The upstream output drops every packet that owns or waits for it, empties
  its retry buffer and returns the credits of what it dropped.
* The downstream input closes every partial packet from the link with a
  synthesized tail flit marked ERR, so every VC along the rest of the path is
  released and the destination NI completes the transaction with an error.
* Both routers clear the C bit of that port in the bundles they export, and
  STATUS of both nodes shows the failed link.

Each end logs ``YNK_EVT_LINK_FAIL``. Until a bypass is committed, a head whose
route uses the failed link is dropped at the router before it
(``YNK_EVT_CONN_DROP``) and its memory transaction times out with SLVERR. A
tile NI whose first hop was the failed link finishes the coherence message it
has started, which the router sinks, and rejects later messages that have no
first hop left.
Firmware then computes a bypass with the configurator and applies it with the
reconfiguration sequence. The memory network goes around the link with deroute
and turn bits. Partitions whose domain routes used the link are routed again
(turn model, Up*/Down* or tree routing), or reported disconnected.

Router isolation
----------------

A router toggles the heartbeat bit of every sideband word it sends every 32
cycles while it is alive. A neighbour that sees no toggle for the heartbeat
timeout, or whose link to it has failed, treats the link as failed as above.
When a router's heartbeat stops, each neighbour logs ``YNK_EVT_NBR_DEAD`` with
the port that faces it, and the fault manager sets the drain exclude bit of the
dead router's node, so its idle bits no longer hold up a reconfiguration. A
router whose every link has failed is isolated the same way, and its own node
sets its drain exclude bit. When the isolated router hosts a controller, the
drain exclude bit of the controller's target NI node is set as well, on the
``NBR_DEAD`` record or on the ``LINK_FAIL`` record that completes the
router's failed links. Each report sets a bit once, so a bit that you clear
over APB stays clear until the next report. The flits buffered in an isolated
router are lost, and their transactions end with a truncation or a timeout at
their NIs.

A target NI whose router dies while it holds part of a request packet closes
that request when its drain exclude bit is set. The request is never issued
to the controller, it is answered with SLVERR like any truncated request, and
the target NI logs ``YNK_EVT_TRUNCATED``. The target NI holds the answer
while the bit is set, because its router's M port takes nothing from it then,
and sends it after the bit is cleared. If the bit stays set, the tile completes
the write by its own entry timeout with SLVERR. The bypass
disables the controller in CTRL_EN, and later requests to it end in DECERR at
the tile NI.

The rest of the chip stays in service. The memory network is rerouted around
the router, and the partition that held its tile is reconfigured without it.
For 22 of the 64 router positions one memory bundle cannot route both
classes around the hole, so the configurator gives M_REQ and M_RSP their own
bundles in MEM_ROUTE and MRSP_ROUTE (see the routing chapter). With the two
bundles every single failed router of the 8x8 mesh can be bypassed.

Fused tiles
-----------

A tile whose ``fuse_disable`` strap is set at reset, or whose PART transit-only
bit becomes active at a commit, is out of service:

* Its NI is held in reset and its ports accept nothing.
* Its router forwards transit traffic as before.
* Its exported member bit is clear, so snoops are not replicated to it.
* Its router's L port sinks every flit routed to it and logs
  ``YNK_EVT_SINK``, which covers responses still outstanding to the tile.

A fused tile is left out of the member masks written after reset, and FUSE_LO
and FUSE_HI show the straps. The same sink applies to an L or M port whose NI
is in reset and to a node with drain exclude set.

Fault log
---------

Every router, tile NI and target NI reports events to its configuration node,
which holds one record and raises a pending bit. The fault manager reads the
pending records over the configuration trees, round robin over the nodes, and
writes each into a 32-entry log with its node number and a 24-bit timestamp.
The event codes and data fields are listed in the interface chapter. A node
counts the events that find its record full in EVENT_LOST, and the log counts
the records that find it full in LOG_OVERFLOW.

You read the oldest entry from LOG_INFO and LOG_DATA and remove it by writing
LOG_POP. Read LOG_INFO first, because bit 31 tells you whether the entry is
valid.

Every event ends in exactly one place: an entry of the log, the record still
held by its node, EVENT_LOST of its node, or LOG_OVERFLOW. A rejected
coherence message raises one ``MSG_REJECT`` event at the sender's node, and a
sunk packet one ``SINK`` event at the router's node. When nothing else raises
events at those nodes, the four therefore add up to the number of rejected
messages or sunk packets, and that is what the tests check.

A record reaches the log within 3 + 32 × P cycles of its event, where P is the
number of nodes that hold records. The fault manager reads the pending nodes
round robin, and one read of a node register completes within 32 cycles (see
the register section of the interface chapter). The 3 cycles are the pending
bit's registers in the node, its group and the top, taken from the idle tree,
because the specification does not state them. The trees have one register
per level at every mesh size, so the bound grows with P and not with the mesh.
A node records its next event only after its record has been read, so R events
raised back to back at one node take R reads. A test that waits for a record
adds the zero-load time of the packet that raises it, 3 cycles per hop and 8
for the two NIs (the corner-latency limit of 50 cycles less its 14 hops).

Interrupt
---------

``irq`` is high while any IRQ_STATUS bit is set whose IRQ_MASK bit is clear.
Bit 0 follows the log (set while LOG_COUNT is not zero), so popping the last
entry clears it. Bits 1 (the log overflowed) and 2 (a reconfiguration ended)
stay set until you write 1 to them. A typical handler reads and pops entries
until LOG_INFO bit 31 reads 0, then clears the sticky bits it has handled.

Verification
------------

The link layer's own testbench covers bit errors, replays and the failure
rules of one link (see the link chapter). The top-level tests below cover
every behaviour of this chapter through the ports of ``ynk_noc_top``, with the
reference model and scoreboard checking each transaction. They run on the 2x2
mesh in ``make test`` and on the 8x8 mesh in ``make test-full``.

Faults are injected by the testbench, never by the design. The bound module
``ynk_fault_inject`` (``dv/tb/ynk_fault_inject.sv``) forces the link channels
of the mesh and the router outputs toward the NIs. It can silence a router's
flits, freeze the sideband words it sends (so their CRC stays good and the
heartbeat bit stops), damage the CRC of body flits, and damage the CRC of
every sideband word of a link. The instance paths it forces are defined once
at the top of that file.

.. list-table::
   :header-rows: 1
   :widths: 20 62 18

   * - Test
     - What it checks
     - Configuration case
   * - ``link_fail_mid``
     - The router (3,3) to (4,3) link on 8x8, (0,0) to (1,0) on 2x2, gets an
       error threshold of 3 and a damaged body flit every 13 flits under load,
       so it fails in the middle of a packet. Writes and messages that cross
       it may end in SLVERR, truncation or rejection and nothing else, at
       least one of them must be cut, both ends must log ``LINK_FAIL`` on the
       facing ports and show the link in STATUS, and the interrupt must rise.
       The bypass is then committed under load, and every tile must reach
       every other tile and every controller.
     - ``bypass_link_3_3_4_3``, ``bypass_link_0_0_1_0_2x2``
   * - ``link_silent``
     - As ``link_fail_mid`` with every sideband word of the link damaged, so
       the transmitter sees no good word and the link fails by the heartbeat
       timeout. The link is (0,0) to (0,1) on 2x2.
     - ``bypass_link_3_3_4_3``, ``bypass_link_0_0_0_1_2x2``
   * - ``snoop_split_fault``
     - A column link of the reset spanning tree fails while every tile keeps
       its snoop stream full and snoops are split across groups at its ends.
       Snoops that the failure cuts may complete by their timeout, every
       other snoop completes whole, no copy arrives twice, and the snoops
       after the bypass commit reach every member.
     - ``bypass_link_3_3_3_4``, ``bypass_link_1_1_1_2_4x4``,
       ``bypass_link_0_0_0_1_2x2``
   * - ``router_dead``
     - Router (3,3) on 8x8, (1,0) on 2x2, stops under load: its flits and
       its outputs to the NIs stop and its sideband words freeze. Every
       neighbour must log ``NBR_DEAD`` with the facing port, the router's
       drain exclude bit must be set and the interrupt must rise. The test
       then pops the log, loads the bypass and commits it under load. Traffic
       that avoids the router must arrive exactly, writes routed through it
       may end in SLVERR, and after the commit every live tile must reach
       every member and every controller that the bypass keeps. The cycles
       from the death to the interrupt and to the commit are printed.
     - ``bypass_router_3_3``, ``bypass_router_1_0_2x2``
   * - ``router_dead_edge``
     - As ``router_dead`` for router (7,5) on 8x8 and (1,1) on 2x2. Both host
       a controller, which goes with the router, so the bypass disables it
       in CTRL_EN and later requests to it end in DECERR. The router stops in
       the first cycle in which its target NI holds part of a write packet,
       with writes to that controller offered every 4 cycles until then. The
       target NI node's drain exclude bit must then be set, the target NI
       must log ``TRUNCATED`` for the cut write, and the bypass must commit
       under load without an abort.
     - ``bypass_router_7_5``, ``bypass_router_1_1_2x2``
   * - ``router_hb_stop``
     - As ``router_dead``, but only the heartbeat stops (the sideband words
       freeze) while the router's flits keep flowing.
     - as ``router_dead``
   * - ``fuse_one``
     - Tile (3,4) on 8x8, (1,0) on 2x2, is fused at reset. FUSE_LO, FUSE_HI,
       PART, the member masks and STATUS must read as fused. Unicasts, snoops
       and line reads and writes of every live tile to every controller cross
       the fused router, snoops must complete without the timeout flag, a
       message addressed to the fused tile must be rejected, and the fused
       tile's ports must never raise a ready or valid output. The live tiles
       then offer 0.3 flits per node per cycle for 3,000 cycles (1,500 on
       8x8), and at least 97% must be taken within the window.
     - none (reset values)
   * - ``fuse_two``
     - As ``fuse_one`` with tiles (0,1) and (1,1) fused on 8x8, and (0,1) and
       (1,0) on 2x2. Tile (0,1) hosts controller 0, which stays in service.
     - none (reset values)
   * - ``fuse_commit``
     - Four reads of tile (2,2) on 8x8, (1,0) on 2x2, wait at controller 0
       while a commit makes the tile transit only and leaves it out of every
       member mask. STATUS bit 4 of its node must read 1, the responses
       released afterwards must be sunk at its router and logged as
       ``SINK`` of class M_RSP, with the records and EVENT_LOST of the node
       adding up to 4 within the bound above, a message addressed to it must
       be rejected,
       and the other tiles must reach every member and every controller.
     - none
   * - ``fuse_part``
     - Tiles (2,2) and (6,5) on 8x8, one in each partition of the
       two-partition case, (1,1) and (2,3) on 4x4, and (0,0) on 2x2, beside
       the one-tile partition (1,1), are fused at reset, and the case is
       loaded. The fuse straps are
       the transit-only bits of the case. PART, the member masks and STATUS
       must read as the case and the straps set them. Every live tile sends
       unicasts to members of its own partition and a snoop, and line writes
       and reads to every controller. Each snoop must complete against its
       partition's member count without the timeout flag, and messages to a
       fused tile or to the other partition must be rejected. The fault log
       must hold nothing but those rejections, so no flit was sunk or
       dropped, and no snoop copy reached a fused router's L port. The
       ``MSG_REJECT`` records, EVENT_LOST and LOG_OVERFLOW must add up to
       the rejected messages. A watch on every link checks that each domain
       head stays inside the partition of its source. On 8x8 the live tiles
       then offer load to random members of their own partition, capped by
       the busiest channel as the testbench chapter describes, with the
       windows and backlog limit of ``uniform``. So do they on 4x4, which
       only a manual run builds (``MESH_X=4 MESH_Y=4 bash dv/tb/run.sh
       fuse_part``).
     - ``two_part_fused``, ``two_part_fused_4x4``, ``two_part_fused_2x2``
   * - ``garbage``
     - Loads the two-partition case. One tile sends messages to a tile of
       the other partition, three-beat messages, header-only messages with a
       second beat, three-beat snoops, acks that match no snoop and reserved
       TUSER bits, and at full rate every kind of illegal burst, 4 KB
       crossings and bursts past its window. Every tile of both partitions
       sends legal traffic meanwhile. Each bad message must come back as an
       error message and each bad burst with its response, none may reach a
       controller, each rejection must leave a ``MSG_REJECT`` record (or a
       count in EVENT_LOST) and each unmatched ack a ``STALE_ACK`` record at
       its destination. Legal traffic must arrive exactly.
     - ``two_part``, ``two_rows_2x2``
   * - ``fault_log``
     - Forty rejected messages fill the log: LOG_COUNT must read 32, and
       LOG_OVERFLOW plus EVENT_LOST the rest, within the bound above after
       the last one. The interrupt must follow
       IRQ_MASK and the write-one-to-clear of IRQ_STATUS bit 1. Entries must
       pop oldest first with their fields, six new events arriving while
       firmware pops must all be accounted for, and the empty log must read
       zero and drop the interrupt.
     - none

A CRC error on the last flit of a replay while the retry buffer wraps is
covered by the link test ``replay_wrap``.

The table gives the figures of seed 1 on the 2x2 mesh (``make test-top``)
and on the 8x8 mesh (``make test-full-top``), where every test of the table
above passed except ``snoop_split_fault``, which the known issues list. Times are counted from the cycle at which the testbench stops
the router or starts to damage the link. The time to the first ``LINK_FAIL``
record is taken from the record's timestamp, and the time to the commit
includes the APB writes that load the bypass case. On the 8x8 mesh these
writes take most of the time to the commit (1,890 writes for
``bypass_router_3_3``), and in ``router_dead`` the sequence itself took 143
cycles by RECONF_CYCLES.

.. list-table::
   :header-rows: 1
   :widths: 44 24 16 16

   * - Measurement
     - Test
     - 2x2 mesh
     - 8x8 mesh
   * - Router death to the interrupt, cycles
     - ``router_dead``
     - 270
     - 242
   * - Router death to the committed bypass, cycles
     - ``router_dead``
     - 1,032
     - 18,053
   * - Heartbeat stop to the interrupt and to the committed bypass, cycles
     - ``router_hb_stop``
     - 270, 1,032
     - passes
   * - Router death inside a write at its target NI to the interrupt, cycles
     - ``router_dead_edge``
     - 267
     - 250
   * - Router death inside a write at its target NI to the committed bypass,
       cycles
     - ``router_dead_edge``
     - 1,059
     - 18,051
   * - Link damage to the first ``LINK_FAIL`` record, cycles
     - ``link_fail_mid``, ``link_silent``
     - 42, 268
     - 
   * - Link damage to the interrupt, cycles
     - ``link_fail_mid``, ``link_silent``
     - 45, 271
     - 46, 271
   * - Link damage to the committed bypass, cycles
     - ``link_fail_mid``, ``link_silent``
     - 790, 1,022
     - 2,217, 2,469
   * - Illegal bursts answered with an error response
     - ``garbage``
     - 42 of 42
     - passes
   * - Bad messages rejected, with their records
     - ``garbage``
     - 13, with 5 ``MSG_REJECT`` records and 8 counted in EVENT_LOST
     - passes
   * - Forged acks, with their records
     - ``garbage``
     - 2, with 1 ``STALE_ACK`` record and 1 counted in EVENT_LOST
     - passes
   * - LOG_COUNT, LOG_OVERFLOW and EVENT_LOST after 40 events
     - ``fault_log``
     - 32, 8, 0
     - passes
   * - Responses to a tile made transit only, logged as ``SINK``
     - ``fuse_commit``
     - 4 of 4
     - passes
   * - Load accepted with one and with two tiles fused, flits per live
       node per cycle
     - ``fuse_one``, ``fuse_two``
     - 0.300, 0.300
     - passes

``fuse_part``, ``fuse_commit`` and ``fault_log`` also pass on the 4x4 mesh,
which you build with ``MESH_X=4 MESH_Y=4 bash dv/tb/run.sh``.

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - 4x4 measurement
     - Figure
   * - ``fuse_commit``, ``SINK`` records and lost events
     - 4 and 0, 168 cycles after the reads were released
   * - ``fault_log``, LOG_COUNT, LOG_OVERFLOW and EVENT_LOST
     - 32, 8, 0
   * - ``fuse_part``, ``MSG_REJECT`` records and lost events for 6 rejected
       messages
     - 4 and 2
