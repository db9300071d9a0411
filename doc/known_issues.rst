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
     - The sequence aborts after 1,731 cycles with 249 errors (bed40d1),
       because the test keeps eight snoops in flight per member and the
       reconfiguration bound covers only four.
   * - ``top8``
     - ``reconf_snoop_cross``
     - The first repartition with snoops in flight aborts after 1,701 cycles
       with 6,644 errors (1b19f64), because snoops with all 63 copies
       delivered time out on late acks. The test also found no RECONF_ABORT
       record in the log after that abort, which has not been traced.
   * - ``top8``
     - ``snoop_fair``
     - 1,004 of 1,575 snoops time out and the longest takes 6,273 cycles
       against 2,699 (bed40d1), because the tile NIs take acks more slowly
       than the copies arrive.
   * - 4x4 (manual)
     - ``snoop_fair``
     - With ``MESH_X=4 MESH_Y=4 dv/tb/run.sh snoop_fair`` (seed 1) the
       longest snoop takes 1,381 cycles against 731 and one times out,
       because the NI of tile 1 refuses acks in 4,321 of 8,000 cycles.
   * - ``top8``
     - ``mem_far``
     - At the reset quotas the far tiles complete 39.0 bursts each against
       270.5 of the nearest (0.14, limit 0.50) on bed40d1. Where their
       requests wait has not been traced.
   * - ``top8``
     - ``snoop_split_fault``
     - 1,462 of the 1,470 snoops completed after the damage carry the timeout
       flag (1b19f64), because the snoop load saturates the 8x8 mesh as in
       ``snoop_fair``.
   * - ``top8``
     - ``partial_pkt_open``
     - None of the eight resets of tile 63 caught a write packet partly
       injected on bed40d1, so the test never reached its check. The test now
       resets the tile after 8 to 15 of its 16 W beats and cuts a packet in 5
       of 8 rounds at 2x2 and 4x4, but it has not run at 8x8 since.

Missed targets
--------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Target
     - Reason
   * - 480 MHz at the slow corner
     - The 2x2 mesh at the layout parameters misses by 0.50 ns (``make
       synth-pnr-mesh``), because the AND that masks a router's exported
       connectivity bits drives 102 loads unbuffered.
   * - 480 MHz from the ports of one tile
     - ``make synth-tile`` (router with the M port, tile NI and node) misses
       by 0.40 ns on paths from its ports on 06ff526, and its worst path has
       not been read on the current RTL.
   * - ``make pnr PNR_TOP=router``
     - Setup misses by 1.02 ns at WC after clock tree synthesis (7d3dd87),
       because the allocation path crosses two input unit macros through
       their input-to-output arcs (a transmitter's ``link_failed`` through
       ``req_out`` of one input unit, the allocator and ``credit_valid`` of
       another into a link receiver), and the macros were closed against the
       30% port budget only. Global routing on M2 to M6 also runs into its
       congestion iterations. Closing it needs tighter budgets on those arcs
       in the input unit runs or a router laid out without input unit macros.
   * - ``make pnr PNR_TOP=tile_ni``
     - Global routing ends with congestion at 55% utilization and at 40%
       (7d3dd87), on the edge stretch where the pins and the hold buffers of
       about 5,400 agent-side endpoints gather (554 gcells with three tracks
       between pins).
   * - ``make pnr PNR_TOP=mesh``
     - Not run on the current RTL, because it reads the router and tile NI
       abstracts, which the two runs above do not produce.
   * - CI within half an hour on two cores
     - ``.ci/run`` took 3,000 s on two cores (75a0639), mostly in the 2x2
       mesh proof, the three 2x2 top-level builds and the mutant copies.

Not yet built
-------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Feature
     - Reason
   * - Gate-level reset check of the 2x2 mesh netlist
     - ``make gate-pnr-mesh`` failed on the netlist of 84a5fca, whose target
       NI grant unit left reset with unknown wait counts, and it has not been
       run on the current RTL, which resets them, because Icarus takes over
       an hour on the mesh netlist.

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
   * - 8x8 tests on the current RTL
     - ``make test-full-mesh`` and ``make test-full-top`` ran on bed40d1, which
       lacks the last outputs held low in reset, the EVENT read clear, the
       epoch detector reset, the snoop trim events, the registered M port
       reset and the reset state of the router and target NI in flat vectors,
       and ``make test-full-noise`` last ran on b1cca5a, because an
       8x8 build and run of every test takes about three hours.
   * - Coverage and elaboration at 8x8
     - ``make coverage`` and ``make elab`` stop at the 2x2 top level, because
       the 8x8 testbenches are not built in CI and Yosys did not finish the
       8x8 mesh in ten minutes.
   * - NIs at the reduced width of the layout in the top level
     - Both NIs at ``DATA_WIDTH`` 64 and ``FLIT_WIDTH`` 192 run only in their
       unit testbenches, because the top-level testbench and reference model
       take the 64-byte line.
   * - Unbounded proofs with the real CRC
     - The link flit path is bounded at depth 15 with the real CRC, because
       its induction step was not decided in 300 s. The router and mesh
       proofs use the CRC model.
   * - Whole packets across the 2x2 mesh
     - The six mesh properties are not shown over whole packets with a
       replay, because such a packet needs a depth of about 22 to 25 and the
       mesh task decides only 7.
   * - Liveness, heartbeats and link failure in the proofs
     - Liveness beyond the link latency, the heartbeat, the error-counter
       leak, link failure inside the router and drain exclusion are not
       proved, because each lies past the proved depths.
   * - Controller reset with requests still arriving
     - No test covers it, because ``reset_ctrl_rsp`` holds the reads for 400
       cycles first. The TRUNCATED event of a cut response to the controller's
       tile can then be counted in EVENT_LOST instead of logged.
   * - Router response bound under load
     - ``mrsp_behind_mreq`` does not reach the bound of the router chapter,
       because its requests never keep the shared output busy in every
       cycle. It has not run at 8x8.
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
     - The 2,000-cycle bound fails with every class saturated toward one
       tile, because no drain order fits and the sequence aborts at its drain
       timeout.
   * - Load of the two-partition case
     - The 48-tile partition of ``two_part`` carries at most about 0.26 flits
       per member per cycle, because its routes need 1.13 flits per cycle on
       the link east from (2,0).
   * - M_RSP wait bound
     - The bound of the router chapter holds only while the M_RSP head requests
       its output in every cycle and no other input sends M_RSP there. Found by
       reasoning, not tested.
   * - Drop decision after a link failure
     - A head can pass on the unicast drop decision registered a cycle before a
       neighbour's link failed and is dropped at the next router instead. Found
       by reasoning, not tested.
   * - Wrapped M_REQ stamp
     - An older M_REQ head falls to grade 0 when its stamp wraps after 32,768
       cycles, by which time its tile NI entry has timed out. Found by
       reasoning, not tested.
   * - C_SNP head without BCAST
     - The router treats it as a unicast on the snoop VC, where it can
       interleave with a broadcast. The tile NI sets BCAST on every C_SNP
       flit, and the router proof assumes it.
   * - DST_M on a tree-routed C_REQ or C_RSP
     - ``ynk_tree_route`` ignores DST_M and ejects such a head at L. The tile
       NI never sets DST_M on those classes, and no router check drops it.
   * - Slow GRANT round trip
     - A tile whose GRANT round trip stays above 16 times GRANT_TIMEOUT
       loses every grant, because the grant life stops doubling there.
   * - Held grants of far tiles
     - Near tiles complete more requests, because a far tile holds each grant
       for its whole round trip and each held grant counts against its
       partition quota.
   * - Target NI partition pick
     - While two partitions wait their GRANTs come in pairs, because the pick
       reads its last winner a cycle late. The long-run shares stay equal.
   * - Out-of-range reads in Verilator
     - Only the Icarus test ``bcast`` sees such a read in the member count,
       because Verilator folds the index back into the array without a
       warning.
   * - Mutant rows of the unit testbenches
     - The ``cfg``, ``router``, ``xni``, ``tni`` and ``tni_axi`` mutant rows
       run the suite up to the failing test, because those testbenches
       cannot run one named test.
   * - Response assertions of the harness in transit-only mode
     - ``a_b_stable``, ``a_r_stable`` and ``a_msg_stable`` of
       ``dv/tb/ynk_tb_top.sv`` are not disabled by the NI reset that the
       transit-only bit applies, so a response stalled as the bit is set
       would fail them. No test stalls a response then. Found by reasoning,
       not tested.
   * - Trim flag of a stored snoop head
     - Mutant M97 (a deliberate test bug, row ``pending``) drops the
       failed-link term from that flag and survives, because no test fails a
       link in the one cycle after the head's pick was decided.
