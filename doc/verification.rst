Verification plan
=================

The block is verified at four levels. Murphi models check the ordering and
replay rules of the link protocol. SymbiYosys proves a link pair, one router
and a 2x2 mesh at small sizes. The hardest units (router, link, tile NI,
target NI and configuration) have testbenches of their own. A directed
SystemVerilog testbench then drives the whole mesh through bus-functional
AXI4, AXI4-Stream and APB4 models and checks every transaction against one
transaction-level reference model written from this specification. Expected
values come from the model, the configurator or an independent calculation,
never from the design.

Before any test loads a partition or fault configuration, the configurator
builds that configuration's channel dependency graph and confirms full
connectivity and the absence of cycles. A configuration that fails is a failed
test, never a skipped one.

Every test runs on fixed seeds, reports its progress, and ends with a line
``N passed, N failed``. A check that cannot run counts as failed. Every test
named in this chapter runs in ``make test`` and passes there unless the
`known issues <known_issues.rst>`__ list it. The top-level test
``coherence`` loads an 8x8 case and runs only in ``make test-full-top``. The
README gives the measured figures.

Testbenches
-----------

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Testbench
     - Location and how you select a test
   * - top level
     - ``dv/tb/run.sh [NAME ...]``, one build per mesh size (see the
       `top-level testbench <testbench.rst>`__). ``make test`` runs it at
       2x2 and ``make test-full`` at 8x8
   * - reference model
     - ``dv/model``, transaction-level, written from this specification
   * - configurator and dependency check
     - ``dv/config``, tests in ``python3 dv/config/test_config.py``
   * - router unit
     - ``dv/unit/router``
   * - allocator unit
     - ``dv/unit/alloc``
   * - mesh of routers and links
     - ``dv/unit/mesh``, test chosen with ``+test=NAME`` or ``all``.
       ``make test`` runs it at 4x4 and ``make test-full`` at 8x8
   * - link unit
     - ``dv/unit/link``, test chosen with ``+test=NAME`` or ``all``
   * - tile NI unit
     - ``dv/unit/tni``
   * - tile NI AXI side
     - ``dv/unit/tni_axi/run.sh``
   * - broadcast unit member count
     - ``dv/unit/bcast``, in Icarus Verilog (``make test-bcast``), because
       its X values show reads outside an array that Verilator folds back
       into it
   * - target NI unit
     - ``dv/unit/xni``
   * - configuration unit
     - ``dv/unit/cfg``
   * - link protocol models
     - ``dv/murphi`` (``make model``, outside CI)
   * - register header
     - ``python3 dv/tests/check_regs.py`` (``make test-regs``)
   * - proofs
     - ``dv/formal`` (``make formal``)

Targets
-------

.. list-table::
   :header-rows: 1
   :widths: 44 56

   * - Target
     - Tests
   * - three cycles per hop at zero load
     - top ``lat_hop``, router ``latency_l_to_output``
   * - AR at (0,0) to header at the target NI of (7,7) within 50 cycles
     - top ``lat_corner``, with a limit scaled to the mesh size
   * - uniform random 0.3 flits per node per cycle accepted in full
     - top ``uniform``, mesh ``random``
   * - the same with one bit error per 10,000 flits on every link, no flit
       lost, duplicated or reordered within a VC
     - top ``uniform_noise``, mesh ``noise``, router
       ``random_seed_N_bit_errors``
   * - top-right 4x4 saturated with hot-spot coherence traffic, the other
       partition's saturation throughput changes by 3% or less, measured with
       and without its memory traffic
     - top ``isolation_seed1``
   * - reconfiguration under load within 2,000 cycles, for the uniform load
       and for a hot spot
     - top ``reconf_load``, ``reconf_abort``

Proofs
------

Each property is written as an immediate assertion for SymbiYosys and as
concurrent SVA in the bound checkers of ``dv/bind`` for simulation. The
`formal proofs <formal.rst>`__ chapter gives the harnesses and the reasons
for each depth. "Every depth" means proved by induction or PDR.

.. list-table::
   :header-rows: 1
   :widths: 28 24 26 22

   * - Property
     - Link pair
     - Router
     - 2x2 mesh
   * - no flit lost or duplicated
     - every depth with the CRC model, depth 15 with the real CRC
     - every depth, NI resets included
     - depth 7
   * - credits never exceed buffer space
     - as above
     - as above
     - depth 7
   * - exclusive VC ownership, no packet interleaving within a VC
     - none
     - as above
     - depth 7
   * - in-order delivery across link replay
     - as above, and the Murphi models
     - none, the link is fault free
     - depth 7
   * - no flit routed to a port whose connectivity bit is clear
     - none
     - as above
     - depth 7
   * - a granted head flit departs within one cycle
     - none
     - as above
     - depth 7
   * - a flit on a clean link is accepted two cycles after it is written
     - depth 20
     - none
     - none
   * - a link fails only for a cause, and for good
     - every depth
     - none
     - none

Corner cases of the requirements
--------------------------------

.. list-table::
   :header-rows: 1
   :widths: 44 56

   * - Case
     - Tests
   * - reconfiguration with broadcasts in flight across the new boundary
     - top ``reconf_bcast``, ``reconf_snoop``, ``reconf_snoop_cross``, tile
       NI ``snoop across a repartition``
   * - CRC error on the last flit of a replay while the retry buffer wraps
     - link ``replay_wrap``
   * - tile fused off with responses still outstanding to it
     - top ``fuse_commit``, tile NI ``t_fused``
   * - two partitions hitting one controller at its quota
     - top ``quota_two_part``, target NI ``quota``, ``reservation``
   * - link that fails mid-packet
     - top ``link_fail_mid``, router ``link_failure_mid_packet``, link
       ``error_threshold``, tile NI AXI ``truncated``, ``truncated head``,
       tile NI ``link cut under a message``

Resets
------

Each reset is tested alone, in mid-traffic, and with an access in the first
cycle after it ends.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Reset
     - Tests
   * - ``rst_n``
     - top ``reset_top``, configuration ``first_access``
   * - ``rst_n`` of one cycle
     - top ``reset_one_cycle`` (from power-up), ``epoch_short_reset``, link
       ``reset_after_fail``
   * - ``tile_rst_n``
     - top ``reset_tile``, ``reset_tile_held``, ``stale_rsp``,
       ``partial_pkt``, ``partial_pkt_open``, tile NI ``t_tile_reset``,
       ``t_credit_reload``
   * - ``ctrl_rst_n``
     - top ``reset_ctrl``, ``reset_ctrl_rsp``, target NI ``ctrl_reset``
   * - ``tile_rst_n`` with a same-line pair in flight
     - top ``same_line_reset``, target NI ``same_line``

Interface behaviour
-------------------

.. list-table::
   :header-rows: 1
   :widths: 44 56

   * - Behaviour
     - Tests
   * - legal bursts of every type, size and length, split per line
     - top ``bursts``
   * - every burst check and its response, W beats of rejected writes consumed
     - top ``errors``
   * - Device order with one ID across RETRY
     - top ``device_order``, tile NI AXI ``device order``
   * - same-line order within a tile
     - top ``same_line``, tile NI AXI ``same line``
   * - entry timeout, held timeout, stale epoch
     - tile NI AXI ``timeout``, ``held timeout``, ``held expiry``,
       ``stale epoch``
   * - coherence messages, delivery fields, rejects and error messages
     - top ``coherence`` (8x8 only), tile NI ``t_unicast``, ``t_delivery``,
       ``t_reject``, ``t_reject_long``
   * - snoop replication, acks, completion, timeout flag, stale acks
     - top ``snoop``, ``snoop_fair``, tile NI ``t_snoop``,
       ``t_snoop_timeout``, ``t_stale_ack``, ``t_lonely_snoop``
   * - backpressure on every port
     - top ``backpressure``, router ``backpressure_all_ports``
   * - token bucket rate and depth
     - tile NI AXI ``regulator``, ``regulator empty``, ``regulator exact``
   * - RETRY, GRANT, grant reclaim, GRANTED without a reservation
     - top ``quota_two_part``, ``grant_reclaim``, ``grant_late``, tile NI
       AXI ``retry``, target NI ``reclaim``
   * - window and member checks repeated at resend after a repartition
     - top ``retry_repartition``, tile NI AXI ``window resend``,
       ``window first``
   * - register map, reset values, PSLVERR cases, node 127
     - top ``regs``, configuration ``reset_values``, ``pslverr``,
       ``broadcast``, and ``check_regs.py``
   * - fault log, event codes, EVENT_LOST, overflow, interrupt
     - configuration ``events``, top ``fault_log``
   * - reconfiguration commit and abort
     - configuration ``commit``, ``abort``, ``commit_tree_busy``, top
       ``reconf_abort``
   * - drain exclude
     - router ``drain_exclude_sink``, top ``reconf_exclude``
   * - routing bits of both networks, drops and their events
     - router ``routing_lbdr_both_networks``, ``drops_logged``
   * - memory bypass of every single failed link and router
     - configurator ``every_link_fault_bypassed``,
       ``every_router_fault_bypassed``
   * - M_RSP on its own bundle (MRSP_ROUTE), M_REQ on MEM_ROUTE
     - router ``mrsp_bundle_lookahead``, ``mrsp_bundle_own_conn``,
       configuration ``mrsp_route``, target NI ``rsp_bundle``, configurator
       ``mrsp_walks_own_bundle``
   * - dependency check finds a planted cycle, a partition crossing and a
       broken tree
     - configurator ``planted_cycle_detected``,
       ``partition_crossing_detected``, ``broken_tree_detected``

Every finding of the `design review <design_review.rst>`__ names the tests
that cover it in the review table.

Coverage
--------

``make coverage`` measures how much of the RTL under ``rtl/`` the tests
exercise, and whether they reach the key events of this plan. It builds and
runs nothing of its own. The suites that it measures are built once, by
``make test``, with Verilator's ``--coverage-line``, ``--coverage-user`` and
``--coverage-per-instance``, and each run writes its data file into
``build/make/coverage/data``. ``make coverage`` depends on those suites, so
on its own it runs them first. ``dv/coverage/run.sh`` then checks their
verdicts, merges the data files with ``verilator_coverage`` and prints the
figures per RTL file and in total. You find the missed points in
``build/make/coverage/missed.txt`` and an annotated copy of the sources in
``build/make/coverage/annotated/``.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Suite
     - Build measured
   * - ``alloc``, ``link``, ``cfg``, ``tni``
     - the unit testbench, with the unit's cover points bound in
   * - ``router_small``
     - the router testbench with two-flit VCs and 64-bit flits
   * - ``xni_small``
     - the target NI testbench with eight entries
   * - ``tni_axi``
     - the tile NI AXI side with 64 and 16 entries, and with 64 entries on
       the register-file macro model
   * - ``top``
     - the 2x2 top-level testbench, one data file per test

The other suites of ``make test`` are not measured. The mesh testbench is
left out because the 2x2 top level contains the same mesh. The run fails
when any of these holds:

* a measured suite has no result, a unit suite has a failure, or the top
  level has a failure that ``dv/known_failures.txt`` does not list
* a build or test leaves no data file, apart from a listed known failure of
  the top level
* lines or branches of the whole RTL are below 90% after the exclusions
* a cover point of ``dv/bind/ynk_cover_*.sv`` is never hit and is not
  excluded
* an exclusion matches no point

Lines and branches
~~~~~~~~~~~~~~~~~~

Verilator places one counter on each statement block and one on each arm of
every ``if``, ``case`` and ``?:``, so each arm is a point of its own. The
report derives two figures from these counters.

.. list-table::
   :header-rows: 1
   :widths: 16 48 36

   * - Figure
     - Points
     - Covered when
   * - lines
     - every source line inside a statement block or an arm
     - a counter whose block or arm holds the line is nonzero
   * - branches
     - every arm: both arms of an ``if`` (an ``if`` without ``else`` has an
       implicit one), every ``case`` item including ``default``, and both
       sides of ``?:``
     - its counter is nonzero

Counters are summed over instances, parameter sets and runs for each source
point. Continuous assignments carry no counter, so ``ynk_noc_top.v``,
``ynk_mesh.v``, ``ynk_mesh_links.v``, ``ynk_channel.v``,
``ynk_onehot_index.v`` and ``ynk_cfg_fabric.v`` have no points of their
own, and code in a generate branch that no build elaborates is not counted
at all.

Exclusions
~~~~~~~~~~

``dv/coverage/exclusions.txt`` holds one excluded point per line: the file, a
fragment of the point's source line, the arm and the reason. A fragment is
used instead of a line number, so the entry still matches after the file
changes around it. An excluded point leaves both the count and the total.
The excluded points are the elaboration-time mask function of the CRC
network, tree writes with the active bit (sent only for the member masks
after reset), defensive defaults that the register map, the routing rules or
the opcodes of the target NI never reach, saturation of counters that need
thousands of events, and the wait arm of the first member word after reset.
A cover point is excluded with a line ``cover LABEL REASON``, and one
iteration of a loop with ``cover LABEL[SCOPE] REASON``.

Cover points
~~~~~~~~~~~~

The cover points are concurrent ``cover property`` statements in checkers
bound into the RTL modules, one file per unit (``dv/bind/ynk_cover_*.sv``).
The top-level testbench compiles every file of ``dv/bind``, and
``dv/coverage/run.sh`` adds each unit's file to its testbench. A label inside
a generate loop counts once per iteration, so the router's class points are
checked per port and class.

.. list-table::
   :header-rows: 1
   :widths: 38 42 20

   * - Event of the plan
     - Cover points
     - Hit by
   * - every class entering and leaving every port of a 5-port and a 6-port
       router
     - ``c_router5_class_in``, ``c_router5_class_out``,
       ``c_router6_class_in``, ``c_router6_class_out``, one per port and
       class that the port can carry
     - top level (5 ports), router (6 ports)
   * - a broadcast head held for lack of whole-packet credits on one port of
       its set
     - ``c_bcast_held_for_credit``
     - router, top level
   * - two broadcasts requesting one router in the same cycle
     - ``c_router_two_bcast_acquire``
     - router, top level
   * - a replay that wraps the retry buffer, and a CRC error on its last flit
     - ``c_link_replay_wraps``, ``c_link_nack_last_of_replay``,
       ``c_link_crc_error``
     - link, router
   * - a good-CRC flit behind the expected sequence number, discarded
     - ``c_link_dup_behind``
     - link
   * - a stale nack ignored, and a replay started by the ack timeout
     - ``c_link_stale_nack``, ``c_link_ack_timeout_replay``
     - link
   * - a link failure with a partial packet of each class on it
     - ``c_link_fail_open_c_req``, ``_c_snp``, ``_c_rsp``, ``_m_req``,
       ``_m_rsp``
     - router
   * - an NI reset with a partial packet in each direction
     - ``c_ni_reset_open_from_ni``, ``c_ni_reset_open_to_ni``
     - router, top level
   * - RETRY, a GRANT used, a GRANT reclaimed, and a GRANTED request without
       a reservation
     - ``c_xni_retry``, ``c_tni_retry``, ``c_xni_grant_used``,
       ``c_tni_grant_resend``, ``c_xni_grant_reclaimed``,
       ``c_xni_granted_without_reservation``
     - target NI, tile NI AXI side, top level
   * - a partition refused at its quota while another is accepted under its
       reservation
     - ``c_xni_quota_refused_reserved_accepted``
     - target NI
   * - a memory request held by an empty token bucket
     - ``c_tni_token_held``
     - tile NI AXI side
   * - each AXI error rule, and a WRAP burst split at a wrap point inside a
       line
     - ``c_axi_size_too_large``, ``c_axi_reserved_burst``,
       ``c_axi_wrap_bad_len``, ``c_axi_wrap_unaligned``,
       ``c_axi_fixed_too_long``, ``c_axi_incr_4k_cross``,
       ``c_axi_outside_window``, ``c_axi_ctrl_disabled``,
       ``c_axi_wrap_split_in_line``
     - tile NI AXI side, top level
   * - a resend that fails the window after a repartition and completes
       with DECERR
     - ``c_tni_resend_window_decerr``
     - tile NI AXI side, top level
   * - a snoop completion with the timeout flag
     - ``c_tni_snoop_timeout``
     - tile NI, top level
   * - a stale response dropped by epoch and one dropped by generation
     - ``c_tni_stale_epoch``, ``c_tni_stale_generation``
     - tile NI AXI side, top level
   * - every event code in the fault log except DEST_DROP, EVENT_LOST and a
       log overflow
     - ``c_log_<code>`` for 13 of the 14 codes, ``c_event_lost``,
       ``c_log_overflow``
     - configuration, top level
   * - a reconfiguration aborted at each step, and one committed with a node
       drain excluded
     - ``c_reconf_abort_step0`` to ``c_reconf_abort_step3``,
       ``c_commit_drain_excluded``
     - configuration, top level
   * - a transfer in the first cycle after each reset
     - ``c_tni_first_after_rst``, ``c_tni_first_after_tile_rst``,
       ``c_xni_first_after_ctrl_reset``
     - target NI, tile NI, top level

Sixteen of the 5-port router points are excluded, because the 2x2 top level
places both 5-port routers on the south edge and both controllers on row 1.
They have no S link, memory requests never reach them from the north, and
memory responses never leave them to the north or cross row 0. The 8x8 mesh
of ``make test-full`` reaches these points, but it is not measured.

Continuous integration
----------------------

``.ci/run`` installs what is missing, ccache among it, and runs ``make -O -j
"$(nproc)" formal lint elab test mutants coverage``. Make starts the goals in
the order given, so the longest single jobs (the 2x2 mesh proof and the 8x8
lint) start first. A tool that is missing and has no Debian package (slang,
sby, eqy) stops the run at once. ``run_suite.py`` prints the elapsed and the
processor time of every suite, and ``dv/tb/run.sh`` its build time.

Most of the processor time goes into compiling the C++ of the testbenches.
Each testbench of ``make test`` is built once, with coverage counters where
``make coverage`` measures it, and the C++ optimization of each build follows
from its compile and run times.

.. list-table::
   :header-rows: 1
   :widths: 34 16 50

   * - Build
     - C++
     - Reason
   * - Unit testbenches, ``cfg``, the 4x4 mesh, the noisy 2x2 top level
     - ``-O0``
     - The runs are short, so the compile dominates.
   * - 2x2 top level of ``make test``
     - ``-O1``
     - Its tests run for minutes, and ``-O1`` both compiles and runs faster
       there than the default ``-Os``.
   * - Mutant copies of ``cfg``, ``xni`` and ``router``
     - ``-O1``
     - Each of their rows simulates tens of thousands of cycles.
   * - Other mutant copies
     - ``-O0``
     - The rows run for seconds.

The construction code (``OPT_SLOW``) is compiled at ``-O0`` everywhere,
because it runs once. The unit and mutant builds keep loops of more than
1,000 statements as loops (``--unroll-stmts 1000``), because Verilator
inlines a testbench task at every call and then unrolls the loops around it.
When ccache is installed, the Makefile passes it to every build with its
cache in ``build/make/ccache``, so the Verilator runtime that each build
links is compiled once per set of flags.

The README gives the result and the running time of the last ``.ci/run``.
