Configuration system and fault log
==================================

The configuration system holds every routing bit, window, quota and timer of
the mesh. It consists of the partition and reconfiguration controller
(``ynk_part_ctrl``), one configuration node per router and tile NI
(``ynk_cfg_node``), one node per target NI (``ynk_xni_node``), and the
registered trees between them. In the block, ``ynk_cfg_tree`` holds the
controller, the trees and the target NI nodes, and each router and tile NI
node sits in its tile (``ynk_tile``) next to the router and NI it configures.
``ynk_cfg_fabric`` puts the tree and all the tile nodes together for the unit
testbench and for synthesis of the configuration system alone. The register map
and the event codes are given in the interface chapter.

Structure
---------

The controller sends one tree word per access to the nodes. The word carries
an operation (write, read or commit), a node number, a register index and
write data. It passes through one register in the controller and one per
group before it reaches the nodes. There is a group for every mesh row and one
for the target NIs, so every node sees a word in the same cycle.

Each node answers on a registered OR tree with a valid bit and 32 bits of read
data. The addressed node answers a read, and every node that a write reaches
answers it, in the same cycle, so the controller sees exactly one answer. A
node access therefore takes a fixed round trip of four cycles through the
trees, and the APB transfer completes in the cycle after the answer. A global
register access takes one wait state.

Two more trees run from the nodes to the controller. The idle tree is an AND of
the per-class idle bits of every router, tile NI and target NI, registered in
the node, in the group and at the top. The pending vector carries one bit per
node that is set while the node holds an event record.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Module
     - Contents
   * - ``ynk_cfg_tree``
     - the controller, the tree stages and the target NI nodes, with one
       tree word per row and the answers of the tile nodes as ports
   * - ``ynk_cfg_fabric``
     - ``ynk_cfg_tree`` and every router and tile NI node
   * - ``ynk_part_ctrl``
     - APB4 slave, global registers, tree issue, member broadcast, fault
       manager
   * - ``ynk_reconf_seq``
     - stop, drain, commit and resume sequence
   * - ``ynk_cfg_log``
     - 32-entry fault log
   * - ``ynk_cfg_node``
     - shadow and active registers of one router and its tile NI, reset epoch,
       event record
   * - ``ynk_xni_node``
     - quotas, grant timeout, drain exclude and event record of one target NI
   * - ``ynk_cfg_down_stage``, ``ynk_cfg_reduce_stage``
     - tree registers (fan-out, OR and AND)
   * - ``ynk_rr_pick``
     - round-robin pick of a pending node (shared with the target NI)

Ports
-----

T is MESH_X × MESH_Y and K is MESH_Y. Node i of a flattened bus is at
``[i*W +: W]``.

.. list-table::
   :header-rows: 1
   :widths: 30 12 58

   * - Port
     - Width
     - Meaning
   * - ``fuse``
     - T
     - fuse straps, sampled every cycle
   * - ``tile_rst_n``
     - T
     - NI reset of each tile (the tile's NI reset register in the block),
       each assertion advances that tile's reset epoch
   * - ``xni_reset``
     - K
     - target NI k is in reset, read back as its STATUS bit 4
   * - ``s_apb_*``
     - 
     - APB4 slave (PADDR 20 bits, data 32 bits)
   * - ``irq``, ``init_done``
     - 1
     - interrupt, and the end of the start-up broadcast
   * - ``rt_cfg_route``
     - T × 54
     - active MEM, DOM, PART, MEMBER, TREE and MRSP bundle (``YNK_RX_*``),
       with MEMBER cleared while the tile is transit only or fused
   * - ``rt_cfg_link``
     - T × 48
     - LINK_CFG in bits 31:0 and ARB_CFG in bits 47:32 (``YNK_LC_*``)
   * - ``rt_drain_exclude``
     - T
     - NODE_CTRL bit 0 of each router node
   * - ``rt_drain_prio``, ``tni_stop``, ``xni_stop``
     - 5
     - classes being drained, and classes stopped at the NIs
   * - ``rt_idle``, ``tni_idle``, ``xni_idle``
     - × 5
     - per-class idle bits into the AND tree
   * - ``rt_link_failed``
     - T × 4
     - failed links N, E, S, W, shown in STATUS
   * - ``*_evt_valid``, ``*_evt_code``, ``*_evt_data``, ``*_evt_lost``
     - 
     - events from every router, tile NI and target NI
   * - ``tni_part``, ``tni_win_base``, ``tni_win_limit``, ``tni_ctrl_en``,
       ``tni_member``, ``tni_token``, ``tni_timeouts``, ``tni_epoch``
     - per tile
     - active tile NI configuration and reset epoch
   * - ``xni_quota``, ``xni_grant_timeout``, ``xni_drain_exclude``
     - per target NI
     - 16 × {reservation[14:8], quota[6:0]}, grant timeout, drain exclude

Start-up
--------

Every node resets directly to the default configuration of its own
coordinates, so a request in the first cycle after reset already finds a
valid configuration. The default is one partition 0 over every tile, XY routes
on both networks with the connectivity bits of the links that exist, a
spanning tree of row 0 plus every column, and the node's own tile transit only
when its fuse is set.

The member masks depend on every fuse, so the controller writes them after
``rst_n`` with two broadcast words (MEMBER_LO, then MEMBER_HI) that load the
shadow and the active copy at once. ``init_done`` rises after exactly
``YNK_INIT_CYCLES`` (64) clock edges with ``rst_n`` high, and PREADY stays low
until then. An APB transfer whose access phase is held across that edge
completes in the first cycle after it.

Normal operation
----------------

You change a shadow register with an ordinary APB write and read it back at
index r. The active copy is read at index r + 64. Immediate registers act when
the write reaches the node. A write to node 127 goes to every router and tile
NI node, and the target NI nodes ignore it. The controller checks every access
against the register map before it sends a word, so an access that fails gets
PSLVERR without reaching a node.

The node advances its 4-bit reset epoch each time the tile's NI reset
register is set, by ``tile_rst_n`` or by the transit-only bit, so a response
from before a transit-only spell cannot match a new entry. Only
``rst_n`` clears the epoch (to 0), and leaving ``rst_n`` never advances it. The
epoch is visible in STATUS bits 14:11 and on ``tni_epoch``, so it has already
advanced when the NI leaves reset.

Reconfiguration
---------------

A write of 1 to RECONF_CMD starts ``ynk_reconf_seq`` unless a sequence is
already running. The sequence follows the steps of the reconfiguration
chapter. Each step raises its stop bits, waits 8 cycles for them to reach the
NIs, and then waits until the idle AND of its classes has been true for 8
consecutive cycles. The classes of the current step are driven on
``rt_drain_prio``. After the last step the controller broadcasts one commit
word, every node copies shadow to active in the same cycle, the configuration
epoch in STATUS advances, and 8 cycles later every stop is released at once.
RECONF_CYCLES then holds the cycles from the command to the release, and
IRQ_STATUS bit 2 is set.

A step that has not drained within DRAIN_TIMEOUT cycles aborts. The stops are
released, nothing is committed, STATUS bit 2 is set, and the controller writes
``YNK_EVT_RECONF_ABORT`` into the log with node 127 and the step number minus
one in the detail field.

Drain exclude
-------------

NODE_CTRL bit 0 forces the idle bits of its node true in the AND tree and is
driven to the router (``rt_drain_exclude``) or the target NI
(``xni_drain_exclude``). You can set and clear it over APB at any time. The
bit is also set when a router is isolated.

* A router node sets its own bit when every link that the router has is
  reported failed.
* When the fault manager logs ``YNK_EVT_NBR_DEAD`` from a router, it writes
  NODE_CTRL of the neighbour behind the reported port. If that neighbour
  hosts a controller, it also writes NODE_CTRL of the controller's target NI
  node.
* The fault manager keeps, for each router that hosts a controller, the links
  that ``YNK_EVT_LINK_FAIL`` records from either end have reported failed.
  The record that completes the router's set of links makes it write
  NODE_CTRL of the controller's target NI node.

Each is taken once per report, so clearing the bit over APB keeps it clear
until the next report. A second record of a link already counted is not a
new report. The writes go out on the tree one at a time, the lowest node
number first.

Fault log
---------

A node keeps one event record. A router event wins over a tile NI event in
the same cycle, and every event that finds the record full, or that its source
reports as lost, is added to EVENT_LOST (16 bits, saturating). The controller
picks a pending node round robin whenever the tree is free of APB traffic,
reads its EVENT register (which clears it), and pushes the record with the
node number and the low 24 bits of TIMESTAMP into the log. A record that finds
the log full is counted in LOG_OVERFLOW and sets IRQ_STATUS bit 1.

The tree serves one operation at a time in this order of priority: the
start-up broadcast, the commit, an APB access, an isolation write, and an
event read. APB accesses therefore never wait for more than one event read.

Verification
------------

The unit testbench drives the fabric at the 8x8 size with two fused tiles
through an APB model, and takes its expected values from the register table,
not from the RTL. The bound checker ``ynk_cfg_chk`` asserts the APB protocol,
the start-up timing, one tree operation at a time, stop bits that only
accumulate during a sequence, and the log bound.

You run it with ``make test-cfg``.

.. list-table::
   :header-rows: 1
   :widths: 22 58 20

   * - Test
     - Checks
     - Result
   * - init
     - ``init_done`` after exactly 64 cycles, PREADY held until then
     - pass
   * - reset_values
     - every register of every node (shadow and active) and every global
       register through the trees, and the exported ports
     - pass
   * - first_access
     - a node write whose access phase spans the end of start-up
     - pass
   * - pslverr
     - strobes, unmapped and absent nodes, read-only registers, active copies,
       reads of node 127, unaligned addresses
     - pass
   * - broadcast
     - writes to node 127 reach every router node and no target NI node
     - pass
   * - epoch
     - reset epoch advances at each tile NI reset, STATUS fields
     - pass
   * - events
     - records from the three kinds of node, irq and mask, EVENT_LOST, log
       overflow and its sticky bit
     - pass
   * - commit
     - shadow write, reconfiguration with a busy router, stop order, commit
       and RECONF_CYCLES
     - pass
   * - abort
     - drain timeout, abort record, old configuration kept, retry with drain
       exclude
     - pass
   * - isolate
     - drain exclude set by failed links and by a dead-neighbour report
     - pass
   * - isolate_xni
     - a dead-neighbour report for router 47 and the link reports that cut
       off router 40 set the bits of target NIs 6 and 2 only, a cleared bit
       stays clear until the next report, and a repeated link report sets
       nothing
     - pass
   * - event_overrun
     - a second router event while the record is full is counted in
       EVENT_LOST, and the log keeps the first
     - pass
   * - limit_words
     - WIN_LIMIT_HI and WIN_LIMIT_LO written one at a time keep each other
     - pass
