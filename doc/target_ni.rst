Target network interface
========================

The target NI (``ynk_target_ni``) connects one memory or I/O controller to
the M port of its router. It takes M_REQ packets from the network, turns each
into one AXI4 INCR burst inside one line, and returns the read data
and write responses as M_RSP packets. It holds up to XNI_ENTRIES requests at
once, each with its own AXI ID and a one-line slot for its data, and it shares
them between the partitions by quota and reservation. It never refuses to take
an M_REQ flit. A request that finds no entry gets a RETRY response, and the
tile NI resends it after a GRANT.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Module
     - Contents
   * - ``ynk_target_ni``
     - eject buffer, credits, request intake and admission, partition counts,
       events
   * - ``ynk_xni_table``
     - entry states, same-line order, issue to the AR and AW channels, R and B
       intake
   * - ``ynk_xni_wdata``
     - write data RAM (two halves of the line) and the W channel
   * - ``ynk_xni_pack``
     - response packets, read data merge stage and RAMs
   * - ``ynk_xni_grant``
     - waiting tiles, grant slots and their timers
   * - ``ynk_rr_pick``
     - round-robin pick as a binary tree, also used by the configuration
       controller

Parameters and ports
--------------------

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Parameter
     - Meaning
   * - FLIT_WIDTH
     - flit payload, at least 192 bits and at least DATA_WIDTH
   * - DATA_WIDTH
     - AXI data width and the data bits of one data flit, a power of two up
       to 256 (one full-size beat is one half line). The tests run 256 and 64.
   * - ADDR_WIDTH
     - address width, below 64
   * - XNI_ENTRIES
     - request entries, a power of two up to 64. The AXI ID width is
       log2(XNI_ENTRIES).
   * - VC_DEPTH
     - flits per class in the eject buffer and credits toward the router
   * - MESH_X, MESH_Y
     - mesh size, MESH_X a power of two
   * - CTRL_INDEX
     - controller number, for reference only

.. list-table::
   :header-rows: 1
   :widths: 34 12 54

   * - Port
     - Direction
     - Meaning
   * - ``rst_n``, ``ctrl_rst_n``
     - in
     - block reset and controller reset, both synchronous
   * - ``coord_x``, ``coord_y``
     - in
     - position of the host router
   * - ``init_done``
     - in
     - no response is injected before it is high
   * - ``cfg_route``
     - in
     - exported bundle of the host router (MRSP bits give the first hop)
   * - ``cfg_quota``
     - in
     - 16 × {reservation[14:8], quota[6:0]}, partition p at ``[16p +: 16]``
   * - ``cfg_grant_timeout``
     - in
     - cycles a grant waits for its resend
   * - ``cfg_stop``
     - in
     - bit M_RSP stops response injection at a packet boundary
   * - ``drain_exclude``
     - in
     - NODE_CTRL bit 0 of the target NI node, seen by the router M port in
       the same cycle
   * - ``m_rtr_valid``, ``m_rtr_flit``, ``s_rtr_credit``
     - out, out, in
     - injection into the router, one credit pulse per freed router slot
   * - ``s_rtr_valid``, ``s_rtr_flit``, ``m_rtr_credit``
     - in, in, out
     - ejection from the router, one credit pulse per freed NI slot
   * - ``ni_reset``
     - out
     - the NI is in reset, so the router sinks flits for it
   * - ``rtr_rx_empty``
     - in
     - the router holds no flit from this NI
   * - ``m_axi_aw*``, ``m_axi_w*``, ``m_axi_b*``, ``m_axi_ar*``, ``m_axi_r*``
     - 
     - AXI4 master, full channel set without user signals
   * - ``idle``
     - out
     - per class, no packet partly received (M_REQ) or injected (M_RSP)
   * - ``evt_valid``, ``evt_code``, ``evt_data``, ``evt_lost``
     - out
     - one event per cycle, and a second one in the same cycle is lost

Widths
------

Every data flit carries one half line of DATA_WIDTH bits, and a request
touches at most one line, so the line holds two data flits. The sizes that
the controller and the testbench see follow from DATA_WIDTH.

.. list-table::
   :header-rows: 1
   :widths: 52 24 24

   * - Figure
     - DATA_WIDTH 256
     - DATA_WIDTH 64
   * - Bytes per data flit (half line)
     - 32
     - 8
   * - Bytes per line, and most data bytes per packet
     - 64
     - 16
   * - Full-size beats per line
     - 2
     - 2
   * - Largest AxSIZE
     - 5
     - 3
   * - WSTRB bits per beat
     - 32
     - 8
   * - Header STRB bits in use (the others are zero)
     - 64
     - 16
   * - Line offset bits of the address
     - 6
     - 4

The memory header keeps every field at its place at any width, and it is 192
bits long, so FLIT_WIDTH must be at least 192 and at least DATA_WIDTH. The
reduced target NI has DATA_WIDTH 64, FLIT_WIDTH 192, XNI_ENTRIES 8 and
VC_DEPTH 2.

Normal operation
----------------

A request packet enters the M_REQ eject buffer (VC_DEPTH flits). Flits of
other classes are not expected at an M port and are dropped with their credit
returned. The intake registers each header and decides on it in the next
cycle. An admitted request takes the lowest free entry. Its header fields are
kept in flops, and its data flits are written into the half-line RAM rows of
the entry together with the line-aligned strobes from the header. The entry
becomes ready for issue when its tail has arrived and no earlier request to
the same line is still open.

A ready entry is picked round robin and goes to the AR channel, or to the AW
channel with its burst queued for the W channel. The AXI ID is the entry
number, the burst is INCR with the request's own size, length and address,
and AxLOCK is 0. The W engine reads one beat per cycle from the write data
RAM and sets WSTRB to the header strobes of the beat's own byte lanes. W beats
follow the AW order and may run ahead of their AW handshake. RREADY and
BREADY are high outside reset. Each R beat is merged into the half line of its
entry (see below), so narrow beats and beats of different IDs can be
interleaved in any order. The entry keeps the worst RRESP of its burst. The
last R beat or the B response completes the entry.

Completed entries are picked round robin for a response packet. A write gets a
header-only WACK, and a read gets RDATA with the data flits of the halves that
its beats touch, lower half first. Both copy TAG, GEN and EPOCH from the
request and carry RESP. A response is started only when a credit is available
and every flit of it is in the NI, and each following flit waits for a credit
of its own. The first hop (LA_PORT) comes from ``ynk_lbdr`` with the MRSP bits
of the host router. RETRY and GRANT messages wait in one queue of their own,
and the NI alternates between that queue and the completed entries at packet
boundaries.

Read data store
---------------

Read data is held in three ``ynk_ram_1r1w`` RAMs of XNI_ENTRIES rows of
DATA_WIDTH bits, each row one half line of one entry. The packer reads the lower-half and
upper-half RAMs, and the merge stage reads the merge RAM, which holds the half
that each entry's beats most recently wrote. At full size each RAM maps to four
``fakeregfile_64x64`` macros. The macros are written without a write mask, so
every write carries a whole half line.

A narrow beat (AxSIZE below the largest) fills only some byte lanes of a
half, so the merge stage rebuilds the half before it writes it. In the cycle
of the R handshake the table works out three lane masks from the entry's beat
address and size, and the merge RAM is read at the entry.

* Beat lanes are the bytes of the beat, from the beat address to the end of
  its aligned size.
* Keep lanes are the lanes of the half below the beat address. Every beat of an
  INCR burst after the first starts on its aligned address, so these are the
  bytes of earlier beats in the half. The first beat of a burst keeps nothing.
* All other lanes are zero.

In the next cycle the merged half is written to the merge RAM and to the
lower-half or upper-half RAM. The beats of one ID arrive in address order, so
a half is complete once the last beat that touches it is written, and the bytes
that no beat touches read as zero. When a beat follows one of its own ID in the
next cycle, its merge RAM read happens at the same edge as that beat's write,
so the merge takes the previous merged half from a register instead of the RAM.
One beat is merged every cycle, and RREADY stays high.

An entry is marked complete at the edge of its last R handshake, one edge
before its last half is written. The packer picks completed entries through a
register and reads the RAM no earlier than two edges after completion, so it
always sees the last half. A read that is answered without being issued (a
truncated request) sends data flits of zero.

Same-line order
---------------

Every admitted request records the youngest open entry of its line (an entry
that is received, waiting or issued) and waits until that entry has its B or
last R. Entries of one line therefore reach the controller one at a time and
in arrival order, even when the controller reorders responses across IDs. A
truncated request keeps its place in this chain, so a later request to its
line still waits for every earlier one.

Quotas, reservations and grants
-------------------------------

Each partition p has a count of the entries and grants that it holds. A
request of partition p is admitted when all of the following hold.

* The count is below the quota of p.
* The count is below the reservation of p, or the sum over all partitions of
  max(count, reservation) is below XNI_ENTRIES.
* The free entries outnumber the grants that are reserved.
* No tile of p is waiting for a grant. This keeps a new request from
  overtaking a refused one.

A refused request gets a RETRY (header only, with its TAG, GEN and EPOCH), and
its tile's waiting count is raised. Whenever a partition with waiting tiles
could be admitted, the NI picks one round robin over partitions and then round
robin over the waiting tiles of that partition, reserves one entry for that
tile in one of XNI_ENTRIES grant slots and sends it a GRANT (header only, TAG
0). There is a slot for every entry, so every free entry can be reserved while
GRANTs are in flight, and the admission rate is not tied to the round trip of a
GRANT and its resend. The
partition and tile picks are registered stages, and an offer is checked
against the current counts and waiting list when it is taken. The partition
pick holds its choice while no partition is eligible. The tile pick registers
its rotation a cycle ahead, from the pointer of the partition that it will
serve in the next cycle, with the grant and the partition move of the current
cycle already applied. The pointer that it reads is therefore never stale, a
tile that is still waiting after a GRANT does not get a second one ahead of
the other waiting tiles of its partition, and an offer made as an entry frees
does not fall to the lowest-numbered waiting tile. No offer is made in the
cycle after a GRANT, because the pick made in the cycle of the GRANT saw the
waiting list as it was before it. A GRANT enters
the same queue as the RETRY messages, behind the RETRY of the refusal that it
answers. If it could overtake that RETRY, the tile would find nothing held,
ignore the GRANT, and wait for another that never comes. A GRANT takes the
next free place in the queue ahead of a new refusal, which waits in the header
register meanwhile. While refused requests arrive back to back and the
responses leave more slowly, each place that frees would otherwise go to the
next refusal, and no GRANT would leave until the requests stopped. A
resend with GRANTED = 1 from a tile that holds a grant uses the oldest grant of
that tile without a quota check. A grant that is not used within its life is
released and logged as ``YNK_EVT_GRANT_RECLAIM`` with the tile as destination.

The grants of one tile are kept in order of age. Each slot points to the next
older grant of its tile and is marked when it holds the newest one, and the
oldest grant of each tile is marked first. A new grant points to the newest
grant of its tile, or is first if the tile holds none. Only a first grant is
used by a resend or reclaimed. When it is released, the grant that points to it
becomes first in the next cycle, and a resend in that cycle already finds it.
If a resend took any grant of its tile, a late resend could take the grant of
a later GRANT, which would then expire before the resend that answers it.

The life of a grant is ``cfg_grant_timeout`` shifted left by the miss level of
its tile. Each tile has a level from 0 to 4, which is 0 after a reset. Every
reclaim of a grant raises the level of its tile by one, and nothing lowers it
until the next reset. The raise also extends every live grant of that tile by
its old life, so all of them then have the life of the new level, as if they
had been given at it. A far tile in a loaded mesh whose resends take longer
than ``cfg_grant_timeout`` to arrive loses a few grants and is then served at a
level where its resends arrive in time. It would otherwise lose every grant it
gets while other tiles keep the waiting list full. A higher level costs
capacity only when a tile ignores its GRANT, and then the entry is held for at
most 16 × ``cfg_grant_timeout`` cycles.

A tile that resends on every GRANT, in the order of its GRANTs and within 16 ×
``cfg_grant_timeout`` cycles of each, loses at most four grants between resets
of the target NI, with ``cfg_grant_timeout`` held constant. The tile's grants
expire oldest first, because they share one life and were given in different
cycles. A grant that becomes first can expire no earlier than the cycle after
its promotion, and the raise of the reclaim before it has then extended its
life. Each lost grant therefore raises the level by one, so at most four are
lost below level 4. At level 4 every grant lives 16 × ``cfg_grant_timeout``
cycles, and by the time its own resend arrives it has been used, because each
resend takes the oldest grant and there are at least as many resends as grants
that were not lost.

A resend with GRANTED = 1 whose grant has already been reclaimed is admitted
under the quota rule without the waiting-tile condition, because it has had its
turn. Only if that rule fails is it refused again, and its tile waits for
another GRANT.

The grant slots are compared with the source tile of a request as its header
is registered, a cycle before the decision, and the result is kept per slot.
When a GRANT fills a slot in that time, the slot's result is set from the
granted tile. The decision then only combines these results with the live
first grants. The promotion of the next grant is made from the registered
release, by comparing each slot's pointer with the released slot, so the
resend lookup does not wait on the release logic. A reclaim raises the miss
level and extends the tile's grants a cycle after the grant expires, from the
registered reclaim, and a GRANT given to that tile in the same cycle takes the
raised level, so grant lives are the same as with an immediate raise. When a
resend uses the expired grant that the reclaim would take in the same cycle,
the resend keeps it and no grant is reclaimed in that cycle. Any other expired
grant is reclaimed in a later cycle, because its timer stays at zero.

The NI admits at most one request or grant every other cycle, so the counts,
sums and free-entry pick that the decision reads are registered and still
current. A
header-only read still needs three response flits, so this does not limit the
throughput.

Special cases
-------------

A request whose packet ends with an error tail (a truncated packet from a
failed link or a reset tile NI) is never issued. It waits for its same-line
predecessors like any other entry and is then answered with SLVERR (WACK for a
write, RDATA with its data flits for a read), and ``YNK_EVT_TRUNCATED`` is
logged with the source tile. SLVERR and DECERR from the controller are passed
back in RESP.

While ``drain_exclude`` is set, the router treats the M port as if the NI were
in reset. It sinks every flit bound for the port, drops its M output register,
reloads its M_REQ credits toward the NI to full, ignores the NI's output and
credits, and closes a response packet that it has partly taken with an error
tail. The NI follows it in both directions.

Requests are handled as follows.

* The NI takes the flit at the head of its eject buffer in the first cycle of
  the exclusion and flushes the rest, so the buffer is empty when the router's
  credits are full again. No M_REQ credit is returned for a flit taken during
  the exclusion.
* From the second cycle of the exclusion no request flit arrives. The request
  that the intake was taking is cut unless its tail was the flit taken in the
  first cycle. An admitted cut request is answered with SLVERR and never
  issued, a refused one is dropped, and either way ``YNK_EVT_TRUNCATED`` is
  logged with the source tile.
* Whole requests that were still in the eject buffer are flushed without an
  answer or an event. Their tile NIs complete them by their entry timeouts.
* The rest of a cut packet is sunk by the router, even if the bit is cleared
  first, so the next flit that reaches the NI is a head. The M_REQ idle bit is
  high again once the cut request is closed.

Responses are handled as follows.

* No response flit is sent from the second cycle of the exclusion. A flit
  already in the output register in its first cycle is ignored by the router.
* If that flit, or an earlier one, belongs to a response packet that is not
  yet complete, the NI drops the rest of the packet one flit a cycle, also
  after the bit is cleared, because the router has closed it. The tile NI
  completes the transaction with the error tail (SLVERR). A response whose
  header-only packet, or whose header, was ignored is lost, and its tile NI
  completes the transaction by its entry timeout. At most one response
  packet is lost or cut by each exclusion.
* Completed entries, RETRY and GRANT messages wait in the NI while the bit is
  set, as under ``cfg_stop``.
* The NI drops its M_RSP credits at the exclusion and, after the bit is
  cleared, ignores credit returns until ``rtr_rx_empty`` is high and then
  loads VC_DEPTH credits, as after a reset. The held responses then leave
  with the current routes.

Requests and responses that do not meet an exclusion are served as before.

Resets
------

The NI is in reset while ``rst_n`` or ``ctrl_rst_n`` is low, and ``ni_reset``
is then high. In reset it takes no flit, returns no credit, drives no AXI
valid or WLAST, and holds RREADY and BREADY low, so the router sinks flits for
it. The
controller must be reset with it, because every open entry is lost. After the
reset the NI ignores credit returns until ``rtr_rx_empty`` is high, then loads
VC_DEPTH credits. A request that reaches the NI in the first cycle after the
reset is taken normally.

During a reconfiguration the NI stops injecting responses at a packet
boundary while ``cfg_stop`` bit M_RSP is set. Completed entries, retries and
grants then wait in the NI and leave with the new routes after the commit.

Timing
------

The grant module holds one slot per entry, so a lookup across all 64 slots
must not sit in series with the reclaim and the miss-level update. The slot
match is therefore registered with the header, the next grant of a tile is
promoted from the registered release, and the miss level is raised from the
registered reclaim, as described above. You time the unit with
``make synth-target-ni`` (full size, CTRL_INDEX 0, slow corner, before
placement). It gives the following figures.

.. list-table::
   :header-rows: 1
   :widths: 50 25

   * - Figure
     - Value
   * - Cells
     - 129,196
   * - Flops
     - 14,658
   * - Worst register path (``u_grant/reclaim_slot_reg`` to ``count_reg``)
     - 1.86 ns, slack +0.15 ns
   * - Worst port path (``cfg_quota`` to ``u_grant/wait_count_reg``)
     - slack +0.10 ns

The worst register path runs through the promotion of the next grant into
the resend lookup and the partition counts. The paths from ``hdr_src_x_reg``
and ``hdr_src_y_reg`` and into ``u_grant/miss_level_reg`` are not reported
separately.

The port path includes the 625 ps input delay of ``cfg_quota``.

Verification
------------

The unit testbench models the router M port at flit level with credits, a tile
side that builds request packets and checks every response, and an AXI slave
memory that takes addresses and data with random back-pressure, executes
bursts in random order after random latency, and interleaves R beats of
different IDs. Expected read data comes from a reference memory that is
updated in the order the requests are sent. The slave asserts that no two
bursts to one line are open at once and that WSTRB stays inside each beat. The
bound checker ``ynk_xni_chk`` asserts credit use, packet framing as the
router takes it, no request flit from the second cycle of a drain exclusion,
no response flit sent and no credit returned during one, AXI stability, bursts
inside a line, that the partition counts equal the held entries plus the live
grants, that a tile gets two GRANTs in a row within one partition only when
its pick found no other waiting tile there, and that the packer never reads a
half in the cycle it is written. Every RDATA flit is checked byte by byte, including the
zero bytes that no beat touched. In every decision cycle the testbench
also compares the grant lookup (hit, slot and partition) with the oldest live
grant slot of the header's tile, which it finds from the cycle in which each
slot was filled.

You run the full-size testbench with ``make test-xni``.

.. list-table::
   :header-rows: 1
   :widths: 20 60 20

   * - Test
     - Checks
     - Result
   * - sizes
     - every size at aligned offsets, write then read then full-line read
     - pass
   * - same_line
     - 600 random reads and writes of any size and offset on four lines
     - pass
   * - errors
     - controller SLVERR and DECERR on reads and writes
     - pass
   * - truncated
     - error tails answered with SLVERR, never issued, logged
     - pass
   * - quota
     - two partitions at one controller, 18 refusals, grants to both
     - pass
   * - reservation
     - shared pool full, the reserved entries of another partition still
       admit
     - pass
   * - reclaim
     - ignored grants reclaimed and logged, then served
     - pass
   * - full_table
     - every entry held and a new reservation for another partition, no
       GRANT while the table is full, one GRANT per freed entry. The tiles
       ignore those two GRANTs and resend only the requests they answered,
       and both grants must be reclaimed before the test ends.
     - pass
   * - grant_queue_full
     - M_RSP credits held until RETRY messages fill the message queue, then
       the quota raised so that a GRANT waits for room. Every request must
       complete and no GRANT may be reclaimed, because every tile resends on
       each GRANT.
     - pass
   * - grant_flood
     - every entry holds a read at the controller while three times as
       many one-flit reads from other tiles arrive back to back and are
       refused, and M_RSP credits return at one flit in three cycles. When
       the held reads are released, the first GRANT must leave within 200
       cycles and no grant may be reclaimed. At full size it left after 81
       cycles with 152 refused reads still queued, where the RTL that let
       refusals go first held it for 1,205 cycles, until the last of them.
     - pass
   * - late_grant
     - four near tiles resend at once and four far tiles 600 cycles after
       each GRANT, with a 256-cycle grant timeout and a quota of a quarter of
       the entries, while every tile keeps 8 requests open (3 in the reduced
       configuration) for 12,000 cycles. At least one grant must be
       reclaimed, the slowest far tile must complete at least 1/16 as many
       requests in the window as the four near tiles together, and no
       request may wait longer from its first send to its response than the
       bound of the interface chapter with a 700-cycle round trip (3,452
       cycles at full size, 9,100 in the reduced configuration).
     - pass
   * - grant_order
     - two tiles wait with three refused reads each, and the quota is raised
       so that six GRANTs leave as fast as the NI gives them. No two
       consecutive GRANTs may go to the same tile.
     - pass
   * - grant_oldest
     - a tile holds two grants, the older one in the higher slot, and resends
       200 cycles after each GRANT with a 256-cycle grant timeout. The
       second GRANT follows the first by about 140 cycles, so the older grant
       expires before the second resend unless the first resend took it. No
       grant may be reclaimed.
     - pass
   * - grant_losses
     - six GRANTs to one tile leave together at level 0, and the tile resends
       3,000 cycles after each, with a 256-cycle grant timeout. At most four
       grants may be reclaimed, and every request must complete.
     - pass
   * - stop
     - no response packet starts while the M_RSP stop is set, and the held
       responses leave after it is released
     - pass
   * - ctrl_reset
     - controller reset under traffic, stray credits ignored, a request in
       the first cycle after the reset
     - pass
   * - rsp_bundle
     - first hop of responses taken from a YX M_RSP bundle
     - pass
   * - narrow_reads
     - 800 requests back to back, mostly narrow reads on 48 lines, with an R
       beat offered almost every cycle and beats of one ID following each
       other directly or one beat apart. Every beat must be taken at once,
       and at full size no RDATA packet may pause between its flits.
     - pass
   * - drain_cut
     - the router model stops a write after its header and after its first
       data flit, and then sets ``drain_exclude``. The M_REQ idle bit must be
       low before the exclusion and high during it, each cut write must be
       answered with SLVERR, logged and never issued, an exclusion with no
       open packet must log nothing, and 20 requests afterwards must be
       served.
     - pass
   * - rsp_exclude
     - 400 reads with RDATA packets of two and three flits, while
       ``drain_exclude`` is set for 1 to 4 cycles every 20 to 60 cycles. The
       router model ignores the port, closes the open response and returns no
       credit while the bit is set, and reports its input empty once every
       credit is back. No flit may be sent from the second cycle of an
       exclusion, the first flit after it must be a head, the NI must never
       exceed the router's credits, at most one response may be cut or lost
       per exclusion, and every other read must be answered with its data.
     - pass
   * - req_exclude
     - 400 single-byte reads, while ``drain_exclude`` is set for 1 to 3
       cycles every 15 to 45 cycles. Before each exclusion the router model
       holds the reads back and then releases them back to back, so that
       the exclusion starts one to three cycles later with request flits in
       the eject buffer. The router model reloads its M_REQ credits at each
       exclusion. The eject buffer must never overflow, no credit may be
       returned for a flit taken during an exclusion, every read that was not
       sent within 4 × VC_DEPTH + 8 cycles before an exclusion must be
       answered, and at most VC_DEPTH reads may be flushed per exclusion.
     - pass

The same testbench also runs a reduced configuration with 8 entries and 2-flit
buffers, where the quota and reservation figures shrink to fit, and the same
sizes at the reduced width (DATA_WIDTH 64, FLIT_WIDTH 192), where every size,
offset and strobe check uses the 16-byte line. Its reference memory and AXI
slave take the line size from DATA_WIDTH, not from the NI.

You run them with ``make test-xni_small`` and ``make test-xni_narrow``.
