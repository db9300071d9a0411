Verification plan
=================

The block is verified at four levels. Protocol models in Murphi check the link
ordering and replay rules before and beside the RTL. SymbiYosys proves the
router and a 2x2 mesh at small sizes. The hardest units (router, link, tile NI,
configuration) have testbenches of their own. A directed SystemVerilog
testbench then drives the full 8x8 mesh through bus-functional AXI4,
AXI4-Stream and APB4 models and checks every transaction against one
transaction-level reference model written from this specification. Expected
values come from the model, the configurator or an independent calculation,
never from the design.

Before any test loads a partition or fault configuration, the configurator
builds that configuration's channel dependency graph and confirms full
connectivity and the absence of cycles. A configuration that fails is a failed
test, never a skipped one.

Every test runs on fixed seeds, reports its progress, and ends with a line
``N passed, N failed``. A check that cannot run counts as failed. Status in the
tables is "landed" when the test is in the repository (its result is in the
latest test run, not here) and "not yet run" when it is planned.

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Testbench
     - Location and how you select a test
   * - top level
     - ``dv/tb/run.sh [NAME ...]``, one build of the full mesh (see the
       `top-level testbench <testbench.rst>`__)
   * - reference model
     - ``dv/model``, transaction-level, written from this specification
   * - configurator and dependency check
     - ``dv/config``, tests in ``python3 dv/config/test_config.py``
   * - router unit
     - ``dv/unit/router``
   * - allocator unit
     - ``dv/unit/alloc``
   * - mesh of routers and links
     - ``dv/unit/mesh``, test chosen with ``+test=NAME`` or ``all``
   * - link unit
     - ``dv/unit/link``, test chosen with ``+test=NAME`` or ``all``
   * - tile NI unit
     - ``dv/unit/tni``
   * - tile NI AXI side
     - ``dv/unit/tni_axi/run.sh``
   * - target NI unit
     - ``dv/unit/xni``
   * - configuration unit
     - ``dv/unit/cfg``
   * - link protocol models
     - ``dv/murphi`` (``make model``, outside CI)
   * - register header
     - ``python3 dv/tests/check_regs.py``
   * - proofs
     - ``dv/formal`` (``make formal``)

Targets
-------

.. list-table::
   :header-rows: 1
   :widths: 44 26 30

   * - Target
     - Test
     - Status
   * - three cycles per hop at zero load
     - top ``lat_hop``, router ``latency_l_to_output``
     - landed
   * - AR at (0,0) to header at the target NI of (7,7) within 50 cycles
     - top ``lat_corner``
     - landed
   * - uniform random 0.3 flits per node per cycle accepted in full
     - top ``uniform``
     - landed
   * - the same with one bit error per 10,000 flits on every link, no flit
       lost, duplicated or reordered within a VC
     - top ``uniform_noise``, mesh ``noise``, router
       ``random_seed_N_bit_errors``
     - top not yet run, mesh and router landed
   * - top-right 4x4 saturated with hot-spot coherence traffic, the other
       partition's saturation throughput changes by 3% or less, measured with
       and without its memory traffic
     - top ``isolation``
     - not yet run
   * - reconfiguration under load within 2,000 cycles, and within the drain
       budget for the uniform load and for a hot spot of each class
     - top ``reconf_load``
     - not yet run

Proofs
------

Each property is proved with SymbiYosys on one router and on a 2x2 mesh with
two-flit VCs, written as an immediate assertion for the proof and as concurrent
SVA in the bound checkers of ``dv/bind`` for simulation. A bounded proof states
its depth.

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - Property
     - Status
   * - no flit lost or duplicated
     - link (depth 24) and router (depth 12) proofs landed, 2x2 mesh not
       yet run
   * - credits never exceed buffer space
     - link and router proofs landed, 2x2 mesh not yet run
   * - exclusive VC ownership, no packet interleaving within a VC
     - router proof landed, 2x2 mesh not yet run
   * - in-order delivery across link replay
     - Murphi models and link proof landed
   * - no flit routed to a port whose connectivity bit is clear
     - router proof landed
   * - a granted head flit departs within a stated bound
     - router proof landed

``dv/formal/run.sh`` runs the proofs (``make formal``). Every one is a bounded
model check, and its depth is the one given here.

Corner cases of the requirements
--------------------------------

.. list-table::
   :header-rows: 1
   :widths: 44 30 26

   * - Case
     - Test
     - Status
   * - reconfiguration with broadcasts in flight across the new boundary
     - top ``reconf_bcast``
     - landed
   * - CRC error on the last flit of a replay while the retry buffer wraps
     - link ``replay_wrap``
     - landed
   * - tile fused off with responses still outstanding to it
     - top ``fused_outstanding``, tile NI ``t_fused``
     - top not yet run, tile NI landed
   * - two partitions hitting one controller at its quota
     - top ``quota_two_part``, target NI ``quota``, ``reservation``
     - landed
   * - link that fails mid-packet
     - top ``link_fail_midpkt``, link ``error_threshold``
     - top not yet run, link landed

Resets
------

Each reset is tested alone, in mid-traffic, and with an access in the first
cycle after it ends.

.. list-table::
   :header-rows: 1
   :widths: 30 40 30

   * - Reset
     - Test
     - Status
   * - ``rst_n``
     - top ``reset_top``, configuration ``first_access``
     - landed
   * - ``tile_rst_n``
     - top ``reset_tile``, ``stale_rsp``, ``partial_pkt``, tile NI
       ``t_tile_reset``, ``t_credit_reload``
     - landed
   * - ``ctrl_rst_n``
     - top ``reset_ctrl``, target NI ``ctrl_reset``
     - landed
   * - ``tile_rst_n`` with a same-line pair in flight
     - top ``same_line_reset``, target NI ``same_line``
     - top not yet run, target NI landed

Interface behaviour
-------------------

.. list-table::
   :header-rows: 1
   :widths: 44 30 26

   * - Behaviour
     - Test
     - Status
   * - legal bursts of every type, size and length, split per line
     - top ``bursts``
     - landed
   * - every burst check and its response, W beats of rejected writes consumed
     - top ``errors``
     - landed
   * - Device order with one ID across RETRY
     - top ``device_order``, tile NI AXI ``device order``
     - landed
   * - same-line order within a tile
     - top ``same_line``, tile NI AXI ``same line``
     - landed
   * - entry timeout, held timeout, stale epoch
     - tile NI AXI ``timeout``, ``held timeout``, ``stale epoch``
     - landed
   * - coherence messages, delivery fields, rejects and error messages
     - top ``coherence``, tile NI ``t_unicast``, ``t_delivery``, ``t_reject``
     - landed
   * - snoop replication, acks, completion, timeout flag, stale acks
     - top ``snoop``, tile NI ``t_snoop``, ``t_snoop_timeout``,
       ``t_stale_ack``, ``t_lonely_snoop``
     - landed
   * - backpressure on every port
     - top ``backpressure``, router ``backpressure_all_ports``
     - landed
   * - token bucket rate and depth
     - top ``token_bucket``, tile NI AXI ``regulator``
     - top not yet run, tile NI AXI landed
   * - RETRY, GRANT, grant reclaim, GRANTED without a reservation
     - top ``quota_two_part``, tile NI AXI ``retry``, target NI ``reclaim``
     - landed
   * - window and member checks repeated at resend after a repartition
     - top ``retry_repartition``, tile NI AXI ``window resend``
     - top not yet run, tile NI AXI landed
   * - register map, reset values, PSLVERR cases, node 127
     - top ``regs``, configuration ``reset_values``, ``pslverr``,
       ``broadcast``, and ``check_regs.py``
     - landed
   * - fault log, event codes, EVENT_LOST, overflow, interrupt
     - configuration ``events``, top ``fault_log``
     - configuration landed, top not yet run
   * - reconfiguration commit and abort
     - configuration ``commit``, ``abort``, top ``reconf_abort``
     - configuration landed, top not yet run
   * - drain exclude
     - router ``drain_exclude_sink``, top ``reconf_exclude``
     - router landed, top not yet run
   * - routing bits of both networks, drops and their events
     - router ``routing_lbdr_both_networks``, ``drops_logged``
     - landed
   * - memory bypass of every single failed link and router
     - configurator ``every_link_fault_bypassed``,
       ``every_router_fault_bypassed``
     - landed
   * - dependency check finds a planted cycle, a partition crossing and a
       broken tree
     - configurator ``planted_cycle_detected``,
       ``partition_crossing_detected``, ``broken_tree_detected``
     - landed

Review findings
---------------

Every finding of the `design review <design_review.rst>`__ has a test.
Findings 1 to 16 come from the review of the plan, 17 to 22 from the review of
its fixes.

.. list-table::
   :header-rows: 1
   :widths: 8 40 30 22

   * - No.
     - Finding
     - Test
     - Status
   * - 1
     - broadcasts crossing at one router
     - top ``bcast_cross``, mesh ``broadcast_cross``, allocator
       ``broadcast_all_or_none``
     - units landed, top not yet run
   * - 2
     - Device writes reordered by RETRY
     - top ``device_order``
     - landed
   * - 3
     - three-beat coherence message
     - tile NI ``t_reject``, top ``coherence``
     - landed
   * - 4
     - partial packet left by an NI reset
     - top ``partial_pkt``, router ``ni_reset_partial_packet``
     - landed
   * - 5
     - stale response after an NI reset
     - top ``stale_rsp``, tile NI ``t_stale_ack``
     - landed
   * - 6
     - credit counters across an NI reset
     - tile NI ``t_credit_reload``, top ``reset_tile``
     - landed
   * - 7
     - dead router or stuck tile blocks every reconfiguration
     - top ``reconf_exclude``, router ``drain_exclude_sink``
     - router landed, top not yet run
   * - 8
     - access in the first cycle after reset
     - top ``reset_top``, configuration ``first_access``
     - landed
   * - 9
     - SA stage does not fit the clock
     - ``make synth`` timing of the router
     - not yet run
   * - 10
     - credit loop of six cycles
     - router ``stream_one_vc_from_N``
     - landed
   * - 11
     - isolation lost to memory traffic
     - top ``isolation``, allocator ``network_priority_starvation_bound``
     - allocator landed, top not yet run
   * - 12
     - ``make pnr`` too large
     - ``make pnr`` cell count of the reduced configuration
     - not yet run
   * - 13
     - error counter counts one error several times
     - link ``noise``, ``leak``
     - landed
   * - 14
     - stale nack rewinds to acknowledged flits
     - link ``stale_nack``
     - landed
   * - 15
     - router flop count low
     - ``make synth`` flop count
     - not yet run
   * - 16
     - order of two tiles writing one line
     - top ``two_writers``
     - landed
   * - 17
     - opposing broadcasts fill each other's buffers
     - top ``bcast_opposing``
     - not yet run
   * - 18
     - held request survives a repartition
     - top ``retry_repartition``, tile NI AXI ``window resend``
     - tile NI AXI landed, top not yet run
   * - 19
     - one deroute port cannot route every shape
     - configurator ``path_shape_unroutable``
     - landed
   * - 20
     - duplicate good-CRC flit starts endless replays
     - link ``dup_behind``
     - not yet run
   * - 21
     - same-line requests with different IDs reordered
     - top ``same_line_reset``, target NI ``same_line``
     - target NI landed, top not yet run
   * - 22
     - draining C_REQ behind memory traffic is too slow
     - top ``reconf_load``, allocator ``drain_priority``
     - allocator landed, top not yet run

Cover points
------------

The coverage run must hit each of these at least once, besides 90% of lines
and branches.

* every class entering and leaving every port of a 5-port and a 6-port router
* a broadcast head held for lack of whole-packet credits on one port of its
  set
* two broadcasts requesting one router in the same cycle
* a replay that wraps the retry buffer, and a CRC error on its last flit
* a good-CRC flit behind the expected sequence number, discarded
* a stale nack ignored, and a replay started by the ack timeout
* a link failure with a partial packet of each class on it
* an NI reset with a partial packet in each direction
* RETRY, a GRANT used, a GRANT reclaimed, and a GRANTED request without a
  reservation
* a partition refused at its quota while another is accepted under its
  reservation
* a memory request held by an empty token bucket
* each AXI error rule, and a WRAP burst split at a wrap point inside a line
* a resend that fails the window after a repartition and completes with
  DECERR
* a snoop completion with the timeout flag
* a stale response dropped by epoch and one dropped by generation
* every event code in the fault log, EVENT_LOST and a log overflow
* a reconfiguration aborted at each step, and one committed with a node drain
  excluded
* a transfer in the first cycle after each reset

Known issues
------------

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Issue
     - Reason
   * - some partition shapes are unroutable
     - One deroute port per router cannot serve two destinations that lie
       due north, south, east or west and are reached through different
       ports. The configurator reports such shapes.
   * - reconfiguration can abort under saturation of several classes
     - The drain budget holds for one saturated class. Buffers of every
       class full toward one tile cannot pass its L port in 2,000 cycles.
   * - DRAIN_TIMEOUT reset value is below the saturated snoop step
     - Firmware sets it to 1,536 or more before reconfiguring under load.
