Known issues
============

This is the one list of failing tests, missed targets, features not yet built
and weaknesses of the block. A failing test stays in its suite and is also
listed in ``dv/known_failures.txt``, so its suite reports it as a known
failure and still passes. Suites carry the names of that file: ``top8`` is the
8x8 top level of ``make test-full-top`` and ``mesh8`` the 8x8 mesh testbench
of ``make test-full-mesh``. Neither runs in CI.

Failing tests
-------------

.. list-table::
   :header-rows: 1
   :widths: 10 20 70

   * - Suite
     - Test
     - Reason
   * - ``top8``
     - ``reconf_snoop``
     - The sequence aborts after 1,731 cycles by RECONF_CYCLES with 249
       errors (1b19f64). The test keeps eight snoops in flight per member,
       and the reconfiguration chapter bounds the sequence of a 64-member
       partition only up to four.
   * - ``top8``
     - ``reconf_snoop_cross``
     - The first repartition with snoops in flight aborts (8,416 errors on
       0cb4752). Snoops with all 63 copies delivered complete by the
       timeout, mostly missing the acks of tiles 0, 1, 6 and 7.
   * - ``top8``
     - ``snoop_fair``
     - With snoops acquired by age (1b19f64), 1,004 of 1,575 snoops complete
       by the timeout and the longest takes 6,273 cycles against the estimate
       of 2,699 (1,031 errors before the age order, 1,006 with it). Up to 415
       acks wait at one tile (tiles 0, 1, 2, 6 and 9 the most), because the
       tile NIs take acks more slowly than the copies arrive. Tiles complete
       8 to 16 snoops in the window (mean 10.6), so the share check passes.
       Every tile sends one ack per snoop, and those of row 0 share the
       spanning-tree trunk with every snoop copy, which the budget does not
       count.
   * - 4x4 (manual)
     - ``snoop_fair``
     - On the 4x4 mesh (``MESH_X=4 MESH_Y=4 dv/tb/run.sh snoop_fair``, seed
       1, 1,024-cycle timeout) the longest completion is 1,381 cycles against
       the estimate of 731, and one snoop completes by the timeout with all
       15 copies delivered, because the NI of tile 1 refuses acks in 4,321 of
       8,000 cycles. Where the extra cycles are spent has not been traced.
   * - ``top8``
     - ``mem_far``
     - At the reset quotas the far tiles complete 39.0 bursts each against
       270.5 of the nearest tiles (ratio 0.14, limit 0.50), although the mean
       wait of 2,157 cycles is within its limit (1b19f64). With the quota of
       16 the ratio is 0.82 and that phase passes. Where the far tiles'
       requests wait at the reset quotas has not been traced.
   * - ``top8``
     - ``snoop_split_fault``
     - The snoop load saturates the 8x8 mesh as in ``snoop_fair``, so 1,462 of
       the 1,470 snoops completed after the damage carry the timeout flag,
       most of them without a lost copy or ack (1b19f64). The link fails with
       snoops split at both of its ends, as the test requires.
   * - ``top8``
     - ``isolation_seed1`` to ``isolation_seed3``
     - The paired form (the same stimulus idle and hot after a reset, 20,000
       cycle windows, judged on the change alone) has not run at 8x8. The
       earlier form answered requests next to controller 4 with SLVERR
       without a fault there.
   * - ``mesh8``
     - ``random``
     - At the fixed 0.3 flits per endpoint per cycle the 8x8 mesh accepted
       0.2781 (d00c410). The load is now capped by the busiest channel of the
       configuration checker (0.193 at 8x8), and that form has not run at 8x8.
   * - ``mesh8``
     - ``noise``
     - The same as ``random``, with bit errors (0.2782 accepted at the fixed
       load). Every flit was delivered intact and in order.

Missed targets
--------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Target
     - Reason
   * - 480 MHz at the slow corner
     - Both routers meet the clock with no negative slack, but register to
       register by +0.11 ns with the M port (``make synth-router-m1``) and
       +0.10 ns without it (``make synth-router-m0``), short of the 0.15 ns
       wanted before placement. The whole 2x2 mesh at the layout parameters
       misses by 0.50 ns (``make synth-pnr-mesh``) through the unbuffered
       AND of 102 loads that masks a router's exported connectivity bits.
       The tile (``make synth-tile``) has not been run since the port
       budgets of flop-driven ports changed.
   * - ``make pnr`` to routed layout
     - The router is now laid out from three block macros, and of the seven
       runs only ``link_tx`` has been laid out. It misses hold at BC by 1 ps,
       with its neighbour latency above its own clock tree, and its config
       now sets a lower latency that has not been run. The earlier per-port
       run of the N input unit closed. The tile NI (48,391 cells) is above
       the guide of about 40,000 cells per run. The other runs have not been
       completed, because the detailed routing of one input unit took about
       two hours on the shared machine.
   * - CI within half an hour on two cores
     - ``.ci/run`` took 2,006 s on two cores (0cb4752). The 2x2 mesh proof,
       the three builds of the 2x2 top level and the mutant copies take most
       of it.
   * - Isolation within 3% at 8x8
     - Not resolved, see ``top8`` ``isolation_seed1`` to ``isolation_seed3`` above.

Not yet built
-------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Feature
     - Reason
   * - Gate-level reset check of the layout netlists
     - ``make gate-pnr-router`` failed on an earlier netlist, where one VC
       count bit stayed unknown after reset in Icarus from an X that reaches
       an AND by two paths. The VC counts, ``out_reg`` and ``la_reg`` of the
       input unit are now flat vectors with a plain reset. ``make
       gate-pnr-mesh`` starts the whole 2x2 mesh netlist from X and runs the
       smoke test on it, and it fails on the netlist of 84a5fca: ``irq`` is
       unknown from cycle 20 after reset, and tile 0 takes AW but never
       raises ``s_axi_wready``. The cause has not been traced.

Not run
-------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Check
     - Reason
   * - 8x8 tests in CI
     - ``make test`` runs the top level at 2x2 and the mesh at 4x4, because
       the 8x8 top-level testbench takes 28 to 37 minutes to build.
       Verilator hierarchical blocks, which would shorten it, do not build
       with the timed tasks of the testbench package.
   * - 8x8 tests on the current RTL
     - Most 8x8 top-level tests last passed on 554c109 (47 of 55), ``make
       test-full-noise`` last ran on b1cca5a and ``make test-full-mesh`` on
       d00c410, because the slower 8x8 tests take about an hour each.
   * - Coverage and elaboration at 8x8
     - ``make coverage`` measures the unit testbenches and the 2x2 top
       level, because the 8x8 testbenches are not built in CI. ``make elab``
       reads the router and the 2x2 top level, because Yosys did not finish
       the 8x8 mesh in ten minutes. The 2x2 top level holds every module kind
       and generate branch, and ``make lint`` checks the 8x8 top level.
   * - NIs at the reduced width of the layout in the top level
     - Both NIs at ``DATA_WIDTH`` 64 and ``FLIT_WIDTH`` 192 run only in
       their unit testbenches, because the top-level testbench and reference
       model take the 64-byte line.
   * - Unbounded proofs with the real CRC
     - The link flit path is proved for every depth only with the CRC
       model and is bounded at depth 15 with the real CRC, because the
       induction step with the real CRC was not decided in 300 s. The router
       and mesh proofs use the CRC model, so a mismatch between the bits
       that transmitter and receiver cover is caught only by the link tasks
       ``bmc`` and ``progress``.
   * - Whole packets across the 2x2 mesh
     - The six mesh properties are not shown over whole packets with a
       replay, because such a packet needs a depth of about 22 to 25 and the
       mesh task decides only depth 7, which reaches one link receiver. The
       assume-guarantee composition of ``doc/formal.rst`` still lacks router
       proofs of the other port kinds and output checks of the rules that
       the router assumes at its inputs.
   * - Liveness, heartbeats and link failure in the proofs
     - The proofs leave out liveness beyond the link latency and the
       departure of a granted head, the heartbeat flit and timeout, the
       error-counter leak, link failure inside the router and drain
       exclusion, because each lies past the proved depths. The link's
       recovery bound is checked in simulation only.
   * - Controller reset with requests still arriving
     - ``reset_ctrl_rsp`` holds the controller's reads for 400 cycles so
       that no request is in the network at the reset. With requests still
       arriving, the TRUNCATED event of a cut response to the controller's
       own tile can be counted in EVENT_LOST instead of logged, while the
       router logs SINK events, and no test covers that case.
   * - Router response bound under load
     - ``mrsp_behind_mreq`` passes at 2x2 and 4x4, but its requests never
       keep the shared output busy in every cycle, so the test does not
       reach the bound of the router chapter. It has not run at 8x8.
   * - Throughput cost of the M_REQ age grades
     - ``mem_hot`` on the 4x4 mesh completes 9.5% fewer bursts with the age
       grades than without them, and the cause has not been traced.

Limits and weaknesses
---------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Limit
     - Reason
   * - Reconfiguration bound under saturation
     - The 2,000-cycle bound holds below snoop saturation of a 64-member
       partition, and for one saturated class. With every class saturated
       toward one tile no drain order fits, and the sequence aborts at its
       drain timeout.
   * - Load of the two-partition case
     - The 48-tile partition of ``two_part`` cannot take 0.3 flits per
       member per cycle, because its routes need 1.13 flits per cycle on the
       link east from (2,0). It carries at most about 0.26, so
       ``reconf_load`` at 8x8 is capped at 0.120 flits per tile per cycle.
   * - M_RSP wait bound
     - The bound of the router chapter holds only while the M_RSP head
       requests its output in every cycle and no other input sends M_RSP to
       that output. Found by reasoning, not tested.
   * - Drop decision after a link failure
     - An input uses a unicast drop decision registered a cycle earlier, so
       when a neighbour's link fails one head can pass on the old decision
       and is dropped at the next router instead. Found by reasoning, not
       tested.
   * - Wrapped M_REQ stamp
     - A stamp wraps after 32,768 cycles, so an older M_REQ head falls to
       grade 0, by which time its tile NI entry has timed out. Found by
       reasoning, not tested.
   * - C_SNP head without BCAST
     - The router treats it as a unicast on the snoop VC, where it can
       interleave with a broadcast. The tile NI sets BCAST on every C_SNP
       flit, and the router proof assumes it.
   * - DST_M on a tree-routed C_REQ or C_RSP
     - ``ynk_tree_route`` ignores DST_M, so such a head is ejected at L.
       The tile NI never sets DST_M on those classes, and no router check
       drops it.
   * - Slow GRANT round trip
     - A tile whose GRANT round trip stays above 16 times GRANT_TIMEOUT
       loses every grant, because the grant life stops doubling there. Its
       late resends are admitted only when the quota allows.
   * - Held grants of far tiles
     - A far tile soon holds each grant for its whole round trip, and each
       held grant counts against its partition's quota, so near tiles
       complete more requests.
   * - Target NI partition pick
     - The pick reads its last winner a cycle late, so while two partitions
       wait their GRANTs come in pairs. The long-run shares stay equal.
   * - Out-of-range reads in Verilator
     - Verilator folds an index outside an array back into it without a
       warning, so only the Icarus test ``bcast`` sees such a read in the
       member count, and the same fault elsewhere would go unseen.
   * - Mutant rows of the unit testbenches
     - The ``cfg``, ``router``, ``xni``, ``tni`` and ``tni_axi``
       testbenches cannot run one named test, so each of their mutant rows
       runs the suite up to the test that fails.
