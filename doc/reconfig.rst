Reconfiguration
===============

Partitions, routes, windows, quotas and token rates can be changed under load.
You write the new values into the shadow registers of the nodes and then start
the reconfiguration sequence. The sequence empties the network class by class
in the order of the class dependencies, copies every shadow register to its
active copy in one broadcast, and lets traffic resume. No flit is lost and no
route ever mixes the old and the new configuration.

Using it
--------

1. Compute the new bits with the configurator and check them there.
2. Write the shadow registers of every node that changes. A write to node 127
   reaches every router and tile NI node at once.
3. Unmask IRQ_STATUS bit 2 if you want the interrupt. The reset value of
   DRAIN_TIMEOUT covers every load of the budget below, so you only change it
   to abort sooner.
4. Write 1 to RECONF_CMD.
5. Wait for IRQ_STATUS bit 2, or until STATUS bit 1 clears. STATUS bit 2 tells
   you whether the sequence committed or aborted, and RECONF_CYCLES how long
   it took. Both bits and RECONF_CYCLES hold the outcome from the first cycle
   in which STATUS bit 1 reads 0.
6. Clear IRQ_STATUS bit 2.

Do not write shadow registers while STATUS bit 1 is set, because a write that
lands before the commit is committed and one that lands after it is not.
Immediate registers (NODE_CTRL, LINK_CFG, ARB_CFG, GRANT_TIMEOUT) can be written
at any time.

Sequence
--------

A request can cause a snoop, a memory request or a response, never the
reverse, so the classes are stopped from the top of that order down. When a
class is drained, every endpoint can still consume it, because what it might
have to send in return is still flowing.

.. list-table::
   :header-rows: 1
   :widths: 10 26 26 38

   * - Step
     - Stopped from this step
     - Drain priority
     - Waits until idle
   * - 1
     - C_REQ
     - C_REQ
     - C_REQ
   * - 2
     - C_SNP
     - C_SNP
     - C_SNP, with no snoop outstanding in any broadcast unit
   * - 3
     - M_REQ
     - M_REQ
     - M_REQ
   * - 4
     - C_RSP, M_RSP
     - C_RSP, M_RSP
     - every class
   * - commit
     - all
     - none
     - 

A stopped NI finishes any packet of that class that it has started and then
starts none. Whole packets that it holds stay in the NI and are injected after
the commit with the new configuration. Each injection checks the window,
controller enables and member mask again, so a request that the new
configuration forbids completes with DECERR, or is rejected, without being
sent. Requests held after RETRY, waiting for tokens, or waiting behind an
earlier request to the same line are held packets too.

During each step, the classes it drains win every arbiter of every router and
NI over the other classes. The drained class therefore competes only with
itself, and a hot spot drains at the one
flit per cycle of its ejection port instead of the share that memory traffic
leaves it.

Each step starts with 8 cycles for the stop to reach every NI. The class is
then counted as drained once the AND of the idle bits of every node has been
true for 8 consecutive cycles. A router is idle for a class when no flit of
that class is in its input VCs or output registers and none is unacknowledged
in its retry buffers, so a flit on a wire is never missed. A tile NI is idle
for a class when it has no packet of that class partly injected and, unless
the class is stopped, no packet of it waiting to be injected. For C_SNP it
also needs no snoop waiting for acks. A target NI is idle when it has no
packet partly received or injected.

A packet is partly injected from the cycle its head leaves the NI until its
tail has left. Packets that a stopped NI holds whole (messages, AXI requests
already split into packets, resends after RETRY) do not count, because none of
their flits is in the network. Without that rule an NI that holds a request
when the stop arrives would never read idle, and under load the step would
always reach its timeout.

At the commit the controller broadcasts one commit word, every node copies its
shadow registers to the active copies, and the configuration epoch in STATUS
advances. Eight cycles later, when every node holds the new bits, every stop
is released in the same cycle.

Snoops across a repartition
---------------------------

A snoop is counted and replicated with one configuration, the one that is
active when its head is injected. The broadcast unit takes the member count
(the bits of the active member mask other than the own tile) in that cycle,
and every router replicates the head along its active spanning-tree bits. The
sequence keeps the two in step for every snoop that the tile has handed to its
NI:

* A snoop injected before C_SNP is stopped completes on the old
  configuration. Step 2 waits until no C_SNP flit is in the network and no
  broadcast unit has a snoop waiting for acks, so every copy has been
  delivered and acked before the commit. The acks travel on C_RSP, which is
  not stopped until step 4.
* A snoop still held by the stop at the commit is injected after the stop is
  released, and it is counted and replicated with the new configuration. If
  its tile has moved to another partition, the snoop goes to the members of
  that partition, and its completion counts their acks.

The commit word reaches every node 2 cycles after the controller sends it,
and the member count follows the new mask 2 cycles after that, well before the
stops are released. No snoop is therefore counted with one mask and
replicated with the other. A tile acks every snoop it receives in the same way, whichever
configuration sent it. The top-level test ``reconf_snoop`` covers this case.

Timeouts and aborts
-------------------

A step that is not drained within DRAIN_TIMEOUT cycles aborts the sequence.
The stops and priorities are released, nothing is committed, and traffic
resumes on the old configuration. STATUS bit 2 is set, and every aborted
sequence logs one ``YNK_EVT_RECONF_ABORT`` from node 127 with the step number
minus one in the detail field. If the log is full, the record is counted in
LOG_OVERFLOW like any other event. The shadow registers keep the new values,
so you can start the sequence again. The next sequence that commits clears
STATUS bit 2.

Drain exclude
-------------

A dead router, a target NI whose controller hangs, or a tile that never takes a
message would keep its idle bits low and make every reconfiguration abort,
including the one that bypasses it. Setting NODE_CTRL bit 0 of its node forces
the node's idle bits true at once and makes the router's L port, or the target
NI's M port, sink every flit routed to it (``YNK_EVT_SINK``). A target NI and
its M port see the bit one cycle after the node, in the same cycle. The fault
manager sets the bit of a router that it isolates, and of the target NI behind
it when the router hosts a controller. You can set or clear it over APB at any
time.

The sink starts with the next flit granted toward the port, so a packet under
way to the tile is cut short, and the router sinks its remaining flits even
after the bit is cleared. The tile NI sees the bit in the same cycle as its
router and closes the cut packet itself. It marks the last flit it holds of
the packet as an error tail, or closes the message at once when the tile has
already taken every flit of it. The tile gets a last beat with TUSER bit 14
set, a cut read completes with SLVERR, and the NI logs
``YNK_EVT_TRUNCATED``. The messages and responses that the NI held in its eject
buffers before the cut are delivered when the tile takes them again. A
target NI closes a cut request the same way, answers it with SLVERR without
issuing it, and logs ``YNK_EVT_TRUNCATED``. It also flushes the request flits
behind the one it takes in the first cycle of the exclusion, because the
router reloads its credits toward the port to full.

The router also takes nothing from the target NI while the bit is set. The
target NI holds its responses during the exclusion, drops the rest of a
response packet that the router has closed, and after the bit is cleared
reloads its M_RSP credits once the router's M input is empty, so the held
responses leave normally (see the target NI chapter).

Drain budget
------------

The requirements allow 2,000 cycles from the command to the resume under
load. The budget below is a worst case under these assumptions:

* Every endpoint consumes at one flit per cycle (tiles keep TREADY, RREADY
  and BREADY high, controllers take one beat per cycle), and a tile acks a
  snoop within 32 cycles of its delivery.
* At most one class is saturated toward one ejection port, which is the
  hot-spot load of the requirements. On every route of the other classes each
  VC holds at most one packet (3 flits) ahead of their last flit.
* Links see bit errors at the rate of the requirements (one per 10,000
  flits).
* The snoops in flight stay within the snoop load given at the end of this
  chapter.

The figures use D = 44 cycles, the zero-load time from the farthest source to
a destination port (15 routers at 2 cycles and 14 links at 1), and an overhead
of 24 cycles per step (8 for the stop, up to 8 through the idle tree, 8 of
hold). A class that is not saturated has at most 15 × 3 = 45 flits ahead of its
last flit, so it drains in 45 + D + 24 = 113 cycles.

A saturated class fills every VC that can hold a flit for the hot port. Routes
are deterministic per destination, so they form a tree into that port with at
most 63 links and 63 tile inputs. With 5 flits per VC and up to 2 flits of a
started packet still in each NI, that is 126 × 5 + 63 × 2 = 756 domain flits
into a tile's L port, 127 × 5 + 64 × 2 = 763 M_REQ flits into a controller's M
port (every tile sends to it), and 71 × 5 + 8 × 2 = 371 M_RSP flits into a
tile's L port (eight target NIs).

Snoops are counted differently, because a broadcast unit holds up to 8 snoops
in flight and every snoop must reach every member. A member at a leaf of the
spanning tree receives every snoop of the other members through its one tree
link. A snoop takes a port only with credits for its whole packet and the
credit loop is 5 cycles, so that link passes one three-flit snoop every 5
cycles. With *n* snoops in flight per member in a partition of *m* members,
the step drains in 5 × (*m* - 1) × *n* cycles plus the overheads. The table
takes 4 snoops per member in a 64-member partition, 63 × 4 = 252 snoops in
1,260 cycles.

.. list-table::
   :header-rows: 1
   :widths: 10 22 26 42

   * - Step
     - Drains
     - Not saturated (cycles)
     - Saturated (cycles)
   * - 1
     - C_REQ
     - 113
     - 756 + 44 + 24 = 824
   * - 2
     - C_SNP and its acks
     - 113 + 32 ack + 89 return = 234
     - 1,260 + 44 + 24 + 32 + 89 = 1,449
   * - 3
     - M_REQ
     - 113
     - 763 + 44 + 24 = 831
   * - 4
     - C_RSP and M_RSP into one port
     - 45 + 45 + 44 + 24 = 158
     - C_RSP 756 + 45 + 44 + 24 = 869, M_RSP 371 + 45 + 44 + 24 = 484
   * - commit
     - 
     - 8 broadcast + 8 settle = 16
     - 
   * - replays
     - 
     - 2 replays of 13 cycles = 26
     - 

With no class saturated the sequence takes at most 660 cycles. Replacing the
one saturated step gives the totals below, all within the 2,000 cycles.

.. list-table::
   :header-rows: 1
   :widths: 40 20

   * - Saturated class
     - Total (cycles)
   * - C_REQ
     - 1,371
   * - C_SNP, 4 snoops in flight per member of 64
     - 1,875
   * - M_REQ
     - 1,378
   * - C_RSP
     - 1,371
   * - M_RSP
     - 986

DRAIN_TIMEOUT resets to 1,536 cycles, 87 cycles above the longest step of the
table (a saturated snoop step), so the sequence commits at every load of the
tables above without a change by firmware.

The requirements name two loads. Under uniform random traffic at 0.3 flits per
node per cycle no domain class converges on one port, but the memory requests
of every tile converge on eight controller ports, so the M_REQ step is taken
at its saturated figure. The isolation load saturates the top-right 4x4
partition with C_REQ toward (7,5). Its tree into that L port lies inside the
16 routers of the partition, with at most 15 links and 15 tile inputs, so at
most 30 × 5 + 15 × 2 = 180 flits wait for the port, and the step takes
180 + 44 + 24 = 248 cycles.

.. list-table::
   :header-rows: 1
   :widths: 46 24 30

   * - Load
     - Longest step (cycles)
     - Total (cycles)
   * - Uniform, 0.3 flits per node per cycle, memory requests from every tile
     - M_REQ, 831
     - 1,378
   * - Hot-spot C_REQ in the top-right 4x4, the rest idle
     - C_REQ, 248
     - 248 + 234 + 113 + 158 + 16 + 26 = 795
   * - Both at once
     - M_REQ, 831
     - 248 + 234 + 831 + 158 + 16 + 26 = 1,513

The budget does not hold when several classes are saturated toward one tile at
once. The buffers toward one tile then hold up to 3 × 756 + 371 = 2,639 flits,
more than its L port can pass in 2,000 cycles, so no drain order can meet the
figure. A step then times out, the sequence aborts and is logged, and you
start it again once the load has eased. The same happens when an endpoint
stops consuming, until you set its drain exclude bit.

The budget also assumes that the routes carry the load. In a partition whose
routes ask more of a link than it can carry, the backlog grows for as long as
the load lasts, and the acks of a snoop wait on C_RSP behind it. Snoops then
complete by their timeout, and step 2 can reach DRAIN_TIMEOUT. The
configuration checker gives the busiest link of a case under uniform load
(``ynk_cfgcheck.py --uniform``).

These figures are a budget that the reconfiguration-under-load test must
confirm by reading RECONF_CYCLES. The top-level test ``reconf_load`` does so,
and the README gives its figures.

Snoop load
~~~~~~~~~~

The snoop step is the one that limits the load. It takes 5 × (*m* - 1) × *n*
+ 189 cycles (44 + 24 + 32 + 89 as in the table), and two limits apply:

* The step must finish within the reset DRAIN_TIMEOUT of 1,536 cycles, so
  (*m* - 1) × *n* must be at most 269.
* The sequence must finish within 2,000 cycles, 660 - 234 = 426 of which go to
  the other steps, so the step may take 1,574 cycles and (*m* - 1) × *n* may be
  at most 277.

The 2,000-cycle figure therefore holds while (*m* - 1) × *n* is at most 269
snoops. That allows 4 snoops in flight per member in a 64-member partition,
and the full 8 in a partition of up to 34 members. At snoop saturation of a
64-member partition (every tile keeps 8 snoops in flight) the leaf link alone
needs 63 × 8 × 5 = 2,520 cycles, the step takes about 2,709 cycles and
aborts at the reset DRAIN_TIMEOUT. With a longer DRAIN_TIMEOUT the sequence
would take about 3,135 cycles. These are upper estimates, because they count
every snoop in flight as still on its way to the leaf.

To reconfigure a large partition under heavy snoop traffic, lower the snoop
load before you write RECONF_CMD, or start the sequence again after an
abort.
