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
     - top ``reconf_bcast``, ``reconf_snoop``, tile NI ``snoop across a
       repartition``
     - landed, failing on the 8x8 top level in ``reconf_load`` (see the
       known issues)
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
     - top ``link_fail_midpkt``, link ``error_threshold``, tile NI AXI
       ``truncated``, ``truncated head``, tile NI ``link cut under a
       message``
     - top not yet run, link and tile NI AXI landed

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
     - tile NI AXI ``timeout``, ``held timeout``, ``held expiry``,
       ``stale epoch``
     - landed
   * - coherence messages, delivery fields, rejects and error messages
     - top ``coherence``, tile NI ``t_unicast``, ``t_delivery``, ``t_reject``,
       ``t_reject_long``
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
     - top ``retry_repartition``, tile NI AXI ``window resend``,
       ``window first``
     - top not yet run, tile NI AXI landed
   * - register map, reset values, PSLVERR cases, node 127
     - top ``regs``, configuration ``reset_values``, ``pslverr``,
       ``broadcast``, and ``check_regs.py``
     - landed
   * - fault log, event codes, EVENT_LOST, overflow, interrupt
     - configuration ``events``, top ``fault_log``
     - configuration landed, top not yet run
   * - reconfiguration commit and abort
     - configuration ``commit``, ``abort``, ``commit_tree_busy``, top
       ``reconf_abort``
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
   * - M_RSP on its own bundle (MRSP_ROUTE), M_REQ on MEM_ROUTE
     - router ``mrsp_bundle_lookahead``, ``mrsp_bundle_own_conn``,
       configuration ``mrsp_route``, target NI ``rsp_bundle``, configurator
       ``mrsp_walks_own_bundle``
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
     - top ``partial_pkt``, ``partial_pkt_open``, ``reset_ctrl_rsp``,
       router ``ni_reset_partial_packet``
     - landed
   * - 5
     - stale response after an NI reset
     - top ``stale_rsp``, tile NI ``t_stale_ack``
     - landed
   * - 6
     - credit counters across an NI reset
     - tile NI ``t_credit_reload``, top ``reset_tile``, ``reset_tile_held``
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

Coverage
--------

``make coverage`` measures how much of the RTL under ``rtl/`` the tests
exercise, and whether they reach the key events of this plan. It does not
build or run anything of its own. The suites that it measures are built once,
by ``make test``, with Verilator's ``--coverage-line``, ``--coverage-user``
and ``--coverage-per-instance``, and each run writes its data file into
``build/make/coverage/data``. ``make coverage`` depends on those suites, so
``make coverage`` alone runs them first. ``dv/coverage/run.sh`` then checks
their verdicts, merges the data files with ``verilator_coverage`` and prints
the figures per RTL file and in total. Its files go to
``build/make/coverage``, with the missed points in ``missed.txt`` and an
annotated copy of the sources in ``annotated/``.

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

The run fails when any of these holds:

* a measured suite has no result, a unit suite has a failure, or the top
  level has a failure that ``dv/known_failures.txt`` does not list
* a build or test leaves no data file, apart from a listed known failure of
  the top level
* lines or branches of the whole RTL are below 90% after the exclusions
* a cover point of ``dv/bind/ynk_cover_*.sv`` is never hit and is not
  excluded
* an exclusion matches no point

Every build uses at most ``VJOBS`` (2) compile jobs. The C++ of a unit whose
tests run for seconds is compiled at ``-O0``, which halves its compile. The
``cfg`` unit and the 2x2 top level keep Verilator's default ``-Os``, because
at ``-O0`` with coverage counters their tests ran 4 to 20 times longer (the
``cfg`` tests 110 s against 5 s, ``uniform`` 90 s against 10 s). The other
suites of ``make test`` (``router``, ``xni``, ``mesh`` and ``top_noise``) are
not measured. The mesh testbench is left out because the 2x2 top level
contains the same mesh.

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
``ynk_onehot_index.v`` and ``ynk_cfg_fabric.v`` have no points of their own, and code in a generate branch that no build elaborates is not
counted at all.

Exclusions
~~~~~~~~~~

``dv/coverage/exclusions.txt`` holds one excluded point per line: the file, a
fragment of the point's source line, the arm and the reason. A fragment is
used instead of a line number, so the entry still matches after the file
changes around it. An excluded point leaves both the count and the total.
The excluded points are the elaboration-time mask function of the CRC
network, tree writes with the active bit (sent only for the member masks
after reset), defensive defaults that the register map, the routing rules or
the opcodes of the target NI never reach, saturation of counters that need thousands of events, and the
wait arm of the first member word after reset. A cover point is excluded with
a line ``cover LABEL REASON``, and one iteration of a loop with
``cover LABEL[SCOPE] REASON``.

Results
~~~~~~~

The figures below come from ``make coverage`` on the current RTL, with every
unit testbench and the 46 tests that it runs on the 2x2 top level passing.
After the router tests ``tree_south_ranges`` and
``tree_south_child_link_failed`` were added, the ``router_small`` run was
repeated with the build flags of ``dv/coverage/run.sh``, and its data file
replaced the earlier one in the merge. The whole of ``make coverage`` has not
been run again since.

.. list-table::
   :header-rows: 1
   :widths: 24 20 14 20 14

   * - RTL
     - Lines
     - %
     - Branches
     - %
   * - ``rtl/cfg``
     - 488 of 488
     - 100.0
     - 323 of 323
     - 100.0
   * - ``rtl/common``
     - 73 of 73
     - 100.0
     - 42 of 42
     - 100.0
   * - ``rtl/link``
     - 176 of 176
     - 100.0
     - 70 of 70
     - 100.0
   * - ``rtl/router``
     - 510 of 510
     - 100.0
     - 199 of 199
     - 100.0
   * - ``rtl/tni``
     - 937 of 937
     - 100.0
     - 434 of 434
     - 100.0
   * - ``rtl/top``
     - 6 of 6
     - 100.0
     - 4 of 4
     - 100.0
   * - ``rtl/xni``
     - 492 of 492
     - 100.0
     - 210 of 210
     - 100.0
   * - total
     - 2682 of 2682
     - 100.0
     - 1282 of 1282
     - 100.0

Before those tests the same run reached 2679 of 2684 lines and 1281 of 1283
branches (99.8%). It missed the S range arm of ``ynk_tree_route.v``, because
no router test placed a tree child below a south port, and the default arm of
the opcode case in ``ynk_tni_axi_rsp.v``. That arm is now excluded, because
only target NIs inject M_RSP and they send no opcode other than RDATA, WACK,
RETRY and GRANT. The cut-response paths of ``ynk_tni_axi_rsp.v``, which the
clean-clone CI run missed, were reached by the top level in this run.

The ``.ci/run`` on a clean clone of the RTL with the target NI drain
exclusion measured 2703/2710 lines (99.7%) and 1305/1308 branches (99.8%)
over the whole suite. Its missed points have not been listed yet.

``make coverage`` itself only merges and reports, in under a minute. The
time of the instrumented builds is given with the test suites under
continuous integration below.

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
   * - every event code in the fault log, EVENT_LOST and a log overflow
     - ``c_log_<code>`` for the 13 codes, ``c_event_lost``,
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
"$(nproc)" formal lint elab test mutants coverage``. The requirements aim at
half an hour for these six targets. The figures here are for a machine with
two cores, where ``make`` runs two targets at a time. A tool
that is missing and has no Debian package (slang, sby, eqy) stops the run at
once. ``run_suite.py`` prints the elapsed and the processor time of every
suite, and ``dv/tb/run.sh`` its build time.

Builds
~~~~~~

On two cores the run is bound by processor time, and most of it goes into
compiling the C++ of the testbenches. Each testbench of ``make test`` is
built once, with coverage counters where ``make coverage`` measures it, and
``make coverage`` only merges and reports. The C++ optimization of each build
follows from its compile and run times.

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
     - ``-Os``
     - Its 50 tests run for minutes.
   * - Mutant copies of ``cfg``, ``xni`` and ``router``
     - ``-O1``
     - Each of their rows simulates tens of thousands of cycles.
   * - Other mutant copies
     - ``-O0``
     - The rows run for seconds.

The construction code (``OPT_SLOW``) is compiled at ``-O0`` everywhere,
because it runs once. The unit and mutant builds keep loops of more than
1,000 statements as loops (``--unroll-stmts 1000``). Verilator inlines a
testbench task at every call and then unrolls the loops around it, so the
router testbench came to 48 MB of C++ at the default limit of 30,000
statements and comes to 32 MB with this one. When ccache is installed, the
Makefile passes it to every build with its cache in ``build/make/ccache``,
so the Verilator runtime that each build links is compiled once per set of
flags. ``.ci/run`` names ``formal`` first and ``make`` lists the longest lint
targets and suites first, so that the run does not end on one of them alone.

Measured time
~~~~~~~~~~~~~

The figures below are processor times, which is what a two-core machine
spends. The new ones were measured pinned to two cores of the shared 8-core
machine (``taskset -c 2,3``) while other builds ran at a load average of 10
to 14. The earlier ones come from the ``.ci/run`` on six cores of the same
machine on 136164b. The unit suites ran in one ``make -O -j2`` with the
targets below, on a clean build folder, in 396 s of elapsed time and 615 s
of processor time, and ccache found 61 of their 210 compiles in its cache.

.. list-table::
   :header-rows: 1
   :widths: 34 18 18 30

   * - Suite
     - Before
     - After
     - Tests passed
   * - ``test-cfg``
     - 305 s
     - 88 s
     - 22
   * - ``test-router_small``
     - 278 s
     - 126 s
     - 43
   * - ``test-tni_axi``
     - 178 s
     - 120 s
     - 90
   * - ``test-xni_small``
     - 111 s
     - 42 s
     - 18
   * - ``test-tni``
     - 101 s
     - 42 s
     - 28
   * - ``test-xni``
     - 99 s
     - 49 s
     - 18
   * - ``test-alloc``
     - 83 s
     - 22 s
     - 9
   * - ``test-tni_narrow``
     - 82 s
     - 34 s
     - 28
   * - ``test-xni_narrow``
     - 68 s
     - 34 s
     - 18
   * - ``test-link``
     - 55 s
     - 25 s
     - 14
   * - ``test-tni_axi_narrow``
     - 49 s
     - 32 s
     - 30

Three suites were timed alone with the commands of their targets, pinned in
the same way. ``test-mesh`` took 441 s at ``-O0`` (a compile of 341 s and
runs of 34 s and 66 s) against 632 s, ``test-top_noise`` 202 s against
331 s, and ``test-router`` 103 s against 166 s measured pinned before the
change. Each passed every test.

``test-top`` then ran alone in the same way and passed its 50 tests in
830 s of processor time (718 s elapsed), against 854 s. The coverage report
of these builds took 24 s and gave 2836/2843 lines (99.8%) and 1326/1329
branches (99.8%), the figures of the six-core run. ``make elab`` took 240 s
and found nothing.

``test-config``, ``lint``, ``formal`` and ``mutants`` were not timed after
that change. Counted at the six-core figure for ``test-config``
(113 s), ``make test`` came to about 2,300 s of processor time, against
3,568 s before. The later figures of all six targets, and the estimate for
two cores, are in the CI run time section of the testbench chapter.

Known issues
------------

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Issue
     - Reason
   * - LBDR cannot route some partition shapes
     - One deroute port per router cannot serve two destinations that lie
       due north, south, east or west and are reached through different
       ports. The configurator routes such shapes with tree routing (see the
       routing chapter), and ``make sweep`` found no shape left unrouted.
   * - reconfiguration can abort under saturation of several classes
     - The drain budget holds for one saturated class. Buffers of every
       class full toward one tile cannot pass its L port in 2,000 cycles.
