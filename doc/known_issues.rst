Known issues
============

This is the one list of failing tests, missed targets and features that are
not built yet. A failing test stays in its suite and is listed in
``dv/known_failures.txt`` as well, so it is reported as a known failure and
does not fail ``make test``. The list names the suite: ``top`` is the 2x2 top
level in ``make test``, ``top8`` the 8x8 top level in ``make test-full`` and
``formal`` the proofs of ``make formal``.

Failing tests
-------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Reason
   * - ``top8`` ``reconf_snoop_cross``
     - The 8x8 run on 0cb4752 (``dv/tb/run.sh`` at 8x8 with the settings of
       ``make test-full-top``) aborted the first repartition with snoops in
       flight (8,416 errors). Snoops completed by the timeout with all 63
       copies delivered. The missing acks were mostly those of tiles 0, 1, 6
       and 7, with tiles 2, 5, 8, 9, 14 and 15 among them in some snoops.
   * - ``top8`` ``reconf_snoop``
     - The 8x8 runs on 1714e1a (``make test-full-top``) and on d8872f4
       (``dv/tb/run.sh`` at 8x8, with the reconfiguration watcher of the
       testbench) failed in the same way, with 291 and 540 errors. On
       d8872f4 the sequence aborted. Of the 30 errors printed, 19 were snoops
       completed by the timeout with all 63 copies delivered and 10 were
       snoops completed at the abort before the acks of tiles 6, 7 or 15
       had been sent, which fits acks held behind
       snoop heads at the L inputs (``snoop_fair`` below).

       In ``make test-full-top`` on d00c410 the test (12 snoops from every
       tile at once, more fed behind them, then the repartition) aborted the
       sequence after 1,729 cycles with 291 errors, and snoops that
       tiles 21 to 46
       issued at its start completed by the 4,096-cycle snoop timeout with
       all 63 copies delivered. Every snoop crosses every link of the
       spanning tree, so 768 snoops of one and two flits need over 1,100
       cycles on each tree link at the least, and a broadcast takes its
       whole set of outputs at once. The 8x8 run did not show whether the
       acks or the broadcasts were late. On the 4x4 mesh the same kind of
       timeout is shown by ``snoop_fair`` (see below), where the acks were
       late, and that is the likely cause here. It has not been confirmed
       on the 8x8 mesh. The test passes on the 2x2 and 4x4 meshes. The
       router no longer holds acks behind a blocked snoop head, and the
       test has not run at 8x8 since. The 8x8 run on 8133ab8, before that
       change, again counted 540 errors. The 8x8 run on 44850b4, with split
       broadcast acquisition, counted 695: the sequence aborted, and
       snoops issued around cycle 4,060 had all 63 copies delivered but
       waited for the acks of tiles 6 and 7 until cycles 8,700 to 9,200.
       Where those acks waited has not been traced.
   * - ``snoop_fair`` on the 4x4 mesh (a manual run of ``dv/tb/run.sh``)
     - With every tile's snoop stream kept full and a 1,024-cycle snoop
       timeout, 121 snoops timed out (214 errors). The router splits the set
       of a snoop head that holds its whole packet, and a stored snoop head
       enters the VC pick only when it can take a port, so acks no longer
       wait behind a blocked snoop head. The snoops wait instead, and those
       of tiles 7, 8, 10, 11, 12, 14 and 15 time out.

       The results below are from ``MESH_X=4 MESH_Y=4 dv/tb/run.sh
       snoop_fair`` (seed 1), and from the same binaries run with
       ``+fair_timeout=256`` (a 4,096-cycle timeout). Whole is the RTL that
       acquired every set whole, Split the first RTL with split sets and one
       acquisition round robin, Aged the RTL that served aged snoop heads
       first in a round robin of their own, and this RTL serves the input
       that acquired least recently first. The first three
       columns were measured before the M_REQ age grades were added. The
       Aged RTL with the grades added gave the same 197 errors and 24,368
       messages checked, so the grades do not change this test.

       =============================== ====== ====== ====== ========
       Measure                         Whole  Split  Aged   This RTL
       =============================== ====== ====== ====== ========
       errors                          7      164    197    214
       snoops timed out                7      85     113    121
       of these, issued by cycle 1,000 5      29     28     18
       tile-cycles of acks refused     46,877 23,277 22,193 20,866
       most acks waiting at one tile   111    50     47     48
       messages checked                25,712 24,144 24,368 24,544
       errors at a 4,096-cycle timeout 0      32     12     0
       =============================== ====== ====== ====== ========

       In the run with the 4,096-cycle timeout no snoop timed out, where 16
       (Split) and 6 (Aged) snoops of tiles 7 to 15 did. The snoops of the
       far tiles are now slow rather than stuck, but at the 1,024-cycle
       timeout more of them time out.

       A probe bound to every input unit of the 4x4 top level, kept outside
       the repository and observing only, gave the same result on this RTL.
       All 58 waits of a snoop VC front of 400 cycles or more were waits for
       the S port, at routers (3, 3), (3, 2), (2, 3), (2, 2), (3, 1),
       (0, 3) and (0, 2), and none was at (3, 0) or (2, 0). The longest was
       1,617 cycles at the L input of (3, 3). In each wait the S port had
       credits for a whole packet in 1 to 6 cycles, and the head lost one
       acquisition (34 waits) or none (24) before it moved, within the bound
       of the router chapter. Every router on the way south shares its S port
       between its own tile and the snoops from the north, so the share of a
       far tile halves at each hop and its snoops are slow. Ranking snoop
       heads by the age of the snoop, as M_REQ heads are ranked by their
       injection stamp, could remove that bias and has not been built.

       The same probe traced the split sets RTL. The N
       input of (3, 0) waited for the W port for 4,324 cycles and lost every
       cycle in which the port had room to the L input, because the W input
       acquired in almost every other cycle and left the one round robin
       pointer just before L. The router chapter gives the bound that the
       present acquisition order gives instead.

       With whole sets the acks were late at the members. The NIs of the
       top-row tiles refused acks in 6,011 to 6,611 of the 8,000 cycles, and
       the C_RSP VC of the L inputs of tiles 12 to 15 lost the pick to a
       snoop head without a request in 1,608 to 1,832 cycles.

       Three other router changes were run against the test and withdrawn.
       Making a snoop head eligible for the pick only when its whole
       registered set had room gave 30 errors, with the first snoop of every
       tile waiting for its set. Reserving the set of a snoop head that had
       waited for the age limit stalled every snoop stream (252 messages
       checked, 141 errors), because a head blocked by one router's
       reservation can hold the credits that the neighbouring router's
       reserving head waits for. Taking the set whole and splitting it only
       after the age limit gave 182 errors and 96 timeouts.

       On the 8x8 mesh (d8872f4, ``dv/tb/run.sh`` at 8x8) the test counted
       1,191 errors, with up to 764 acks waiting at tile 63, and on 8133ab8
       again 1,191. On 44850b4, with split broadcast acquisition, it counted
       1,031, and the tile NIs of the top row still refused acks in 3,225 to
       5,681 cycles, with up to 380 acks waiting at tile 62.
   * - ``top8`` ``mem_far``
     - The 8x8 run on 8133ab8 (``dv/tb/run.sh`` at 8x8 as ``make
       test-full-top`` runs it), the first with the M_REQ age grades,
       counted 128 errors, against 483 on d8872f4 before them. At the reset
       quotas the 61 near tiles keeping 32 line requests open at controller
       0 and the 3 far tiles keeping 16 completed 9,725 and 150 bursts, and
       the longest wait from address to response was 19,808 cycles, over
       the test's limit of 8,192 cycles (half the entry timeout), with no
       error response. With the quota of 16 the controller completed 4,185
       bursts in 34,264 cycles (0.12 per cycle, against 0.39 at the reset
       quotas), 42 requests ended with SLVERR at the entry timeout and 86
       grants were reclaimed. By Little's law about 1,950 open requests
       served at 0.12 per cycle wait about 16,000 cycles, so at 8x8 the
       requests this test keeps open exceed what a quota of 16 can serve
       within the entry timeout. A rate of 0.12 per cycle fits 16 requests
       over a round trip of about 130 cycles (calculated, not traced). The
       part of the wait that the design adds beyond the load has not been
       separated, and the test's load has not been set from the quota as
       the limit of ``grant_late`` is. The test passes on the 2x2 and 4x4
       meshes. The target NI tile pick and the router arbitration have
       changed since 8133ab8 and have not run at 8x8.
   * - ``top8`` ``isolation``
     - The spread of the idle figure cannot be brought well below 1% within
       the two hours that ``make test-full-top`` gives a test on the 8x8
       mesh. The figure varies like a count of delivered messages, and the
       first idle phase of each load now runs until its standard error is
       0.18% (see the isolation window in the testbench chapter). With the
       batch deviation of about 3.2% expected on 8x8 with coherence only,
       that is about 320,000 cycles per phase, and the four phases of that
       load alone take 9 to 14 hours at 25 to 40 cycles per second. The earlier
       form, with 20,000-cycle windows, gave a change of 0.00% with
       coherence only and an idle spread of 1.65% over seeds 1 to 3
       (0.08284 to 0.08422 flits per tile per cycle). The new form has not
       run on the 8x8 mesh. On the 4x4 mesh it gave an idle spread of 0.40%
       with coherence only at 350,000 cycles, and with memory traffic a
       change of +0.17% and a spread of 0.11% at 72,000 cycles (see the
       isolation window in the testbench chapter).
       The 8x8 runs of b1cca5a and of d00c410 (``make test-full-top``)
       with seed 1 gave the same coherence figures and answered requests
       with SLVERR from cycle 109,130 (reads and writes of tiles 6, 7, 13,
       14 and 15 in the first run, reads of tile 15 in the second when this
       was written), in the memory phase of partition 0 with partition 1
       idle and no fault injected. A mechanism that fits was found in the target
       NI and fixed. It has not been reproduced as an entry timeout on a
       smaller mesh, and the 8x8 run has not been repeated, so it is not
       shown that it was the cause. The target NI sent RETRY and
       GRANT messages through one queue of four places, and a refusal took
       every place that freed. While refused requests kept arriving faster
       than the controller's responses left, no GRANT left, so no waiting
       tile was served, nothing new was admitted past the waiting tiles,
       and the held requests ran into the 16,384-cycle entry timeout. In
       this test every tile of partition 0 goes on sending to every
       controller, so refused requests keep arriving at a controller whose
       earlier requests wait for a GRANT. The errors came within one scan
       of the 64 entries, so the expired entries were first sent within a
       few 16-cycle ticks of each other, which fits requests refused
       together at the start of the phase. In ``mem_hot`` on the 4x4 mesh
       before the fix a GRANT waited up to 238 cycles for a place, and the
       tiles next to the controller completed up to nine times as many
       bursts as the far ones. A GRANT now enters the queue ahead of the
       next refusal. The xni test ``grant_flood``, with M_RSP credits back
       at one flit in three cycles, saw its first GRANT 1,205 cycles after
       the release before the fix, once every refused read had passed, and
       81 cycles after it. ``mem_hot`` passed on the 4x4 mesh before the
       fix, and it and the new ``mem_busy`` pass on the 2x2 and 4x4 meshes
       after it (``MESH_X=4 MESH_Y=4 bash dv/tb/run.sh mem_busy mem_hot``,
       seed 1), with no entry timeout logged. The longest wait from an
       address handshake to its response was 6,519 cycles in ``mem_hot`` and
       10,143 cycles in ``mem_busy`` (tile 12, far from the hot controller),
       which includes the wait for earlier bursts of the same AXI ID. That
       leaves less margin to the 16,384-cycle timeout than the bound in the
       interface chapter suggests, and it has not been traced. ``mem_busy``
       has not been run before the fix. On the 4x4 mesh after it, the
       memory phases of ``isolation`` answered every burst without an error
       (72,000 cycles each, see the isolation window in the testbench
       chapter).
   * - ``mesh8`` ``random``, ``noise``
     - In ``make test-full-mesh`` on d00c410 the open-loop random test of
       the 8x8 mesh testbench (72 endpoints, tiles and controllers, 0.3
       flits per endpoint per cycle) accepted 0.2781 of 0.3000 over its
       3,000-cycle window, with 554 flits left in the source queue of
       endpoint 8, and 0.2782 with one word in 10,000 damaged over 10,000
       cycles (1,531 flits at endpoint 8). Every flit was delivered intact
       and in order, and the zero-load, stream and crossing-broadcast tests
       passed (44 cycles corner to corner). The run on b1cca5a gave 0.2801
       and 0.2785. In this mix the routers that also host a controller
       endpoint offer 0.6 flits per cycle between them, and with XY routing
       the edge-column links between rows 3 and 4 carry 0.78 flits per cycle
       by calculation. Where the router saturates in this mix has not been
       traced. The top-level ``uniform`` test, whose load is the
       requirement's, is accepted in full at 8x8.

Missed targets
--------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Target
     - Status
   * - Uniform random traffic at 0.3 flits per node per cycle accepted in
       full, with one bit error per 10,000 flits
     - Met on the 8x8 top level. Without bit errors ``make test-full``
       on d00c410 (``uniform``) accepted 0.3000 of the 0.3000 offered over a
       10,000-cycle window after 1,000 cycles of warm-up, with 1 flit left
       waiting. With one error per 10,000 words ``make test-full-noise`` on
       the earlier b1cca5a (``uniform_noise``) accepted 0.3000 with 1 flit
       left waiting, and has not run on the current RTL. Not met by the
       open-loop random test of the 8x8 mesh testbench, whose 72 endpoints
       include the eight controllers (see ``mesh8`` above).
   * - 480 MHz at the slow corner
     - With the age grades of M_REQ heads, ``make synth-router-m1`` meets
       the clock on register-to-register paths by +0.01 ns, short of the
       0.15 ns wanted before placement, and misses it by 0.42 ns from
       ports. Its worst register path starts at the L input's VC count and
       runs through that input's request, an output arbiter and the N
       input's credit return into the credit count of the N link receiver.
       The worst port path is the same path started at ``s_l_valid`` with
       the 625 ps port delay. With grades compared only between M_REQ
       requests, the same target gave +0.02 ns and -0.35 ns, with the worst
       register path again from the L input's VC count into a link
       receiver's credit count, and the worst port path from
       ``s_mp_valid``. Before the grades the same target gave
       +0.07 ns and -0.36 ns, with the worst register path starting at an
       M input's VC count. Those were the figures of the second attempt at
       this RTL (see the implementation chapter). The
       first attempt gave -0.62 ns and -0.54 ns (``make synth-router-m1``)
       and -0.48 ns and -0.61 ns (``make synth-router-m0``), both on the
       single gate that masked the own C bits for every input's route
       compute. The second attempt gave +0.10 ns register to register and
       -0.36 ns from ports without the M port (``make synth-router-m0``,
       worst port path from ``s_l_valid``). The tile (``make synth-tile``) meets the clock by +0.03 ns register to
       register and misses it by 0.40 ns from ``s_mp_valid``, the target
       NI's input with the 625 ps port delay, on the current RTL. The tile NI (``make
       synth-tile-ni``: +0.53 ns register to register, +0.25 ns from
       ports), the target NI (``make synth-target-ni``: +0.17 ns and
       +0.10 ns) and the configuration fabric (``make synth-cfg-fabric``:
       +1.11 ns and +0.40 ns) meet the clock.
   * - ``make pnr``
     - Not run to the end. The router is now laid out from three block
       macros (one input unit for the four mesh ports, one for L and M, and
       the link transmitter), with the port identity of the input unit a pin
       tied in the router. Of the seven runs only ``link_tx`` has been laid
       out on this configuration, and it does not close: worst hold slack
       -1 ps at BC, with its 80 ps of neighbour latency 15.9 ps above the
       smallest insertion delay of its own tree at BC. Its config now sets
       50 ps, which has not been run. The earlier per-port run of the N
       input unit (``PNR_TOP=input_n`` on fc08a7d) closed with +44 ps of
       setup slack at WC and +1 ps of hold slack at BC. The tile NI
       synthesizes to 48,391 cells at the layout parameters, above the guide
       of about 40,000 cells per run, and has not been split. The router and
       mesh runs and their power grids have not been run. Each block run of
       the router meets the generic 30% port budget, while the allocation
       path crosses the input unit macro twice in a cycle, so the block runs
       can close and the router run still miss. The mesh places the router
       with the M port at all four tiles, because the router without it has
       no macro of its own.
   * - Reconfiguration under load within 2,000 cycles
     - Met on the 8x8 top level at the load the case's routes can carry.
       In ``make test-full-top`` on 1714e1a, ``reconf_load`` committed 476
       cycles after the command under the uniform load with memory traffic
       from every tile and 536 cycles after it under the hot spot, both by
       RECONF_CYCLES, with no flit lost, duplicated or delivered outside its
       partition, and ``reconf_abort`` committed 958 cycles after its second
       command. The uniform load is capped at 0.120 flits per tile per cycle
       there, below the 0.3 of the requirements, because the checker's
       busiest channel of the reset routes, (0,4) south, carries 4.136 flits
       per cycle for every flit offered per tile, and the test asks at most
       half of a link of it. On the 2x2 mesh the commits take 87 and 82
       cycles and on the 4x4 mesh 171 and 175 (``MESH_X=4 MESH_Y=4
       dv/tb/run.sh``, load capped at 0.264). If every class is saturated
       toward one tile at once, no drain order fits in 2,000 cycles, and the
       sequence aborts at its drain timeout.
   * - CI within half an hour on two cores, and within the 60 minutes
       that CI may take
     - Not met. ``.ci/run`` on a clean clone of 8a38e8f, pinned to two
       cores of a machine whose other six cores ran a layout and six 8x8
       simulations, passed in 3,948 s (66 minutes). The estimate from the
       processor time of each target is about 53 minutes, or 55 minutes
       with 300 s more of proofs (README and ``doc/testbench.rst``), and no
       idle two-core run has been made. ``.ci/run`` on 3222dd2, pinned to
       four cores while 8x8 simulations ran on the other four, passed in
       2,539 s with 8,516 s of processor time, which is at least 71 minutes
       on two cores. The proofs, the testbenches of
       the 2x2 top level and the 4x4 mesh, and the mutant copies take most
       of it. The 2x2 mesh proof spends most of its time in Yosys preparing
       its model (``doc/formal.rst``).

Not built or not run
--------------------

* A response cut by a controller reset on its way to the controller's own
  tile completes with SLVERR, but its TRUNCATED event is counted in
  EVENT_LOST of that node, and not logged, whenever the tile's router is
  logging SINK events for requests it sinks during the reset.
  ``reset_ctrl_rsp`` delays every read at the controller by 400 cycles, so
  that no request is left in the network at the reset, and no test covers
  the case with requests still arriving.
* Both NIs at the reduced width (``DATA_WIDTH`` 64, ``FLIT_WIDTH`` 192) run
  in their unit testbenches only (``make test-xni_narrow``, ``make
  test-tni_narrow`` and ``make test-tni_axi_narrow``). The 2x2 top level has
  not been elaborated at reduced widths, and its testbench and reference
  model take the 64-byte line of ``YNK_LINE_BYTES``.
* In the ``bypass_router_3_3`` case the domain network is split into two
  partitions (rows 0 to 3 and 4 to 7), so that each partition meets the hole
  at its edge.
* The 48-tile partition of ``two_part`` cannot accept uniform traffic at 0.3
  flits per member per cycle. Its turn-model routes (X first, Y first to SE)
  would need 1.13 flits per cycle on the link east from (2,0), and 1.12 in
  ``two_part_fused`` (``ynk_cfgcheck.py --uniform 0.3``), so it can take at most
  about 0.26 flits per member per cycle. In ``isolation`` at 8x8 it took 0.08363
  flits per tile per cycle alone with seed 1 (the run was stopped after that
  phase). Up*/Down* routes (``ynk_cfggen.py --updown``) need 2.66 on the link
  east from its root (2,2), and with them the partition measured 0.062. No
  routing of that shape brings the four links between columns 3 and 4 below
  0.82.
* ``reconf_snoop_cross`` and ``mem_far`` have not run on the 8x8 mesh. The
  snoop timeouts of the 8x8 runs have not been reproduced below 8x8, and the
  SLVERR answers were reproduced by ``mem_far`` on the 4x4 mesh (failing
  tests above). On the 4x4 mesh (``MESH_X=4 MESH_Y=4 dv/tb/run.sh``,
  seed 1) ``reconf_snoop_cross`` passes with six commits within 418 to 643
  cycles by RECONF_CYCLES, 739 snoops on exactly their old members and 229
  on exactly their new ones, and 1,362 requests across the moving boundary,
  416 delivered and 946 rejected, none on the wrong side of the commit. The
  rejected requests overflowed the log by 80 records over its rounds, so
  part of its log check saw only rejections. ``reconf_snoop``,
  ``reconf_load``, ``reconf_abort``, ``reconf_exclude`` and ``reconf_bcast``
  pass there with the watcher. Both new tests pass on the 2x2 mesh
  (``MESH_X=2 MESH_Y=2 dv/tb/run.sh``, seed 1), and so do ``reconf_snoop``, ``reconf_load``,
  ``reconf_abort``, ``reconf_exclude`` and ``reconf_bcast`` with the watcher
  of the reconfiguration checks. There ``reconf_snoop_cross`` committed six
  times within 103 to 167 cycles by RECONF_CYCLES, 687 snoops reached
  exactly their old members and 57 exactly their new ones, and of 405
  requests across the moving boundary 185 were delivered and 220 rejected,
  none on the wrong side of the commit. ``mem_far`` gave a longest wait of
  766 cycles at the reset quotas and 1,372 with the quota of 16, with 11
  grant reclaims in the second phase, so a resend came later than
  GRANT_TIMEOUT even on the 2x2 mesh, and every burst still ended OKAY. In
  the last round of ``reconf_snoop_cross`` the rejected requests overflowed
  the log by 40 records, so the log check of that round saw only the first
  32.
* An earlier form of both tests ran on the 4x4 mesh (``MESH_X=4 MESH_Y=4
  dv/tb/run.sh``, seed 1). ``reconf_snoop_cross`` with four rounds and the
  command 40 cycles after the snoops started committed after 615, 526, 522
  and 467 cycles by RECONF_CYCLES, every snoop completed without the
  timeout flag and after all its acks, 294 snoops reached exactly their old
  members and 154 exactly their new ones, and of 452 requests across the
  moving boundary 218 were delivered and 234 rejected, none late.
  ``mem_far`` with one phase of 40,000 cycles at the reset quotas completed
  16,212 bursts with OKAY (1,182 of them from the four far tiles), with a
  longest wait of 4,268 cycles (4,077 at the far tile 15) and no grant
  reclaim or other record in the log. That run also found that the timing
  rule of the watcher, as first written, rejected snoops accepted before
  the release and injected after it, and that a tile moved to a partition
  in which it only sends was counted as idle. Both rules were corrected
  before the 2x2 run.
* The 8x8 top-level testbench and the 8x8 mesh testbench take tens of minutes
  to build, so ``make test`` runs the top level on the 2x2 mesh and the mesh
  tests on 4x4. ``make test-full`` runs both at 8x8 and is not part of CI.
  The top-level test ``coherence`` loads an 8x8 configuration case and runs
  only there. The other tests that load a case use ``two_rows_2x2`` on the
  2x2 mesh.
* The fault tests ``router_dead``, ``router_dead_edge``,
  ``router_hb_stop``, ``link_fail_mid``, ``link_silent``, ``garbage``,
  ``fuse_one``, ``fuse_two``, ``fuse_commit`` and ``fuse_part`` passed on the
  8x8 top level in ``make test-full-top`` on d00c410, and ``fault_log``
  passed when run from the same build.
* The link pair's flit path (exactly once, in order, window and credits) is
  proved for every depth only with the CRC model of ``doc/formal.rst``
  (task ``kind``). With the real CRC the induction step was not decided
  within 300 s, so with the real CRC these properties are bounded at depth
  15 (task ``bmc``). From the RTL timing, a go-back-N replay of the full
  four-entry retry buffer ends with its last flit accepted 8 cycles after
  the damaged flit was on the wire, so depth 15 holds such a replay of flits
  written from the first cycle after reset.
* The router proof with NI resets (task ``ni_reset``) is bounded at depth
  8. Without NI resets the router properties are proved for every depth by
  k-induction at length 1 (task ``kind`` in ``make formal``), which took
  the place of the bounded task ``bmc`` (depth 9). The proof uses the CRC
  model, a fault-free east link and the reduced sizes of ``doc/formal.rst``,
  and it leaves out the M, N, S and W ports beyond staying quiet, link
  failure and drain exclusion. Every step failure on the way was a gap in
  the harness invariants and none was a design fault. The state in which
  the L output's VC of one class is owned by the L input whose VC of that
  class is in drop mode is excluded by the proved owner invariant. The
  check that nothing is handed to an NI in reset, and every property with
  NI resets, still hold only to depth 8, because the induction invariants
  have no form for NI resets yet (``doc/formal.rst``). The bounded task ``inv`` has not
  been run with the invariants of the passing proof. With split broadcast
  acquisition the task passes with invariants for the snoop branches to
  do, the snoop read pointer, the snoop tail count and the acquisition
  order. In the cover task ``split`` the solver reached a split
  acquisition in step 5, but the run gave no verdict before it was
  stopped while it wrote the trace, and ``make formal``, ``bmc`` and ``inv`` were not run on that
  RTL.
* The 2x2 mesh proof is bounded at depth 7, six cycles after reset. Frame 6
  alone took 311 s in the pinned ``make formal`` run of ``doc/formal.rst``,
  and frame 7 was stopped undecided after 19 minutes in an earlier run, so
  depth 8 does not fit. Depth 7 covers a flit from an NI into its own
  router and across one link receiver, not a second hop, a replay after
  damage, or a whole packet at its destination. The mesh leaves out NI
  resets, link failure and drain exclusion.
* The 2x2 mesh proof takes longer on its own than the formal share of a
  two-core CI run (about 15 minutes). In a ``make formal`` run pinned to two
  cores it took 1,537 s and set the wall time (``doc/formal.rst``). It stays
  in ``make formal`` and CI, because the requirements name it.
* The router and mesh proofs and the link task ``kind`` use a CRC model that
  gives every CRC its init value (``doc/formal.rst``). A mismatch between
  the message bits that the transmitter and the receiver cover would pass
  there, and only the link pair tasks ``bmc`` and ``progress``, which keep
  the real CRC, would catch it.
* The router delivers a C_REQ or C_RSP head at L of a tree-mode router even
  when DST_M is set, because ``ynk_tree_route`` ignores DST_M. The tile NI
  never sets DST_M on those classes, so the mesh proof assumes the same, and
  no check in the router drops such a head.
* The proofs leave out liveness beyond the two-cycle latency of a clean link
  and the one-cycle departure of a granted head, the heartbeat flit, the
  heartbeat timeout, the error-counter leak, link failure inside the router
  and drain exclusion. The recovery bound after link damage is checked in
  simulation only.
* The 8x8 top-level build does not meet the aim of 15 minutes within 12 GB.
  The latest two builds took 1,665 s with three compile jobs and 1,887 s
  with four on a loaded machine, with a Verilator peak of 6.3 GB and compile
  jobs of up to about 4 GB (see the testbench chapter), so ``make
  test-full`` stays outside CI.
  Verilator hierarchical blocks, which would cut it further, do not build
  with the timed tasks of the testbench package.
* ``make coverage`` measures the unit testbenches and the 2x2 top level, not
  the 8x8 mesh.
* ``make elab`` reads the router and the top level at 2x2, not at 8x8.
  Yosys elaborates every instance as its own module, and the 8x8 mesh alone
  ran for over ten minutes without finishing. The 2x2 top holds every module
  kind and the same generate loops. ``make lint`` checks the 8x8 top.
* The router's SA requests are built from registers. On that RTL ``make
  test-top`` (46 tests, ``lat_hop`` 3.00 cycles per hop on both networks,
  ``lat_corner`` 13 cycles against the scaled budget of 14), ``make
  test-tni``, ``make test-xni``, ``make test-xni_small`` and the router
  ``ni_reset`` proof passed. With the second timing attempt (own C-bit
  copies per input unit, per-port drop checks of NI arrivals, the sideband
  change word and the ST select loaded every cycle), ``make
  test-router_small`` and ``make test-router`` (43 tests each), ``make
  test-alloc`` (9 tests), ``make test-mesh`` (4x4, 3 cycles per hop, one VC
  streaming 400 flits in 406 cycles on five credits, random and noise) and
  ``make elab`` passed. ``make test-router`` and ``make test-alloc`` passed
  on the first attempt as well. ``make test-top``, ``make test-top_noise``, the
  other NI suites and the router proofs have not run on that RTL.
* A tile whose GRANT round trip stays above 16 x GRANT_TIMEOUT (4,096 cycles
  at reset) still loses every grant, because the grant life stops doubling
  there. Its late resends are admitted only when the quota rule allows.
* Since every reclaim raises the miss level, a far tile soon holds its grants
  for its whole round trip instead of losing them, and each held grant counts
  against the quota of its partition. In the xni test ``late_grant`` (``make
  test-xni``) the four near tiles completed 515 requests in the window and the
  slowest far tile 83, with 8 grants reclaimed and a longest wait of 1,590
  cycles. The RTL that raised the level once per burst of reclaims gave 929,
  117, 30 and 1,652 cycles. Its far tiles lost grants more often, and their
  late resends were admitted past the waiting tiles, which freed quota
  sooner. Both stay within the wait bound of the interface chapter, and the
  8x8 tests ``grant_late``, ``mem_far`` and ``mem_hot`` have not been run on
  this RTL.
* The partition pick of the target NI also reads its last winner a cycle
  late, and the partition of an offer is chosen two cycles before its GRANT,
  so while two partitions wait the GRANTs go to them in pairs. A probe run of
  the xni testbench (8 entries, two partitions with three refused reads each,
  not in the suite) gave GRANTs to partitions 8, 8, 9, 9, 8, 9. The long-run
  shares stay equal. Leaving the granted partition out of the next pick
  would drop the next offer and move the partition, which spaces GRANTs four
  cycles apart while partitions alternate, against two without it. Giving
  the partition pick the pointer of the next cycle, as the tile pick is
  given, would not be enough alone, because the partition of the first offer
  after a GRANT is picked in the cycle of that GRANT. Neither change has been
  made.
* The target NI row of the implementation chapter (93,076 cells, +0.58 ns)
  is from the RTL with 8 grant slots. The figures of the current RTL, with 64
  slots, are in the timing section of the target NI chapter
  (``make synth-target-ni``).
* A controller that refuses nothing admits requests in their order of
  arrival at its port. Before the age grades of M_REQ heads, the
  round-robin arbiters of the mesh tilted that order toward the tiles near
  it. In ``mem_hot`` on the 4x4 mesh before the GRANT fix, the tile on the
  controller's router at (3,1) completed 2,333 bursts and tiles 12 and 13
  at the far side 291 and 254. With the age grades the tiles completed 485
  to 894 bursts each (seed 1). GRANTs still go round robin over tiles, not
  over requests. With every tile of the 4x4 mesh keeping 16 line requests
  open at controller 4 (an earlier form of ``grant_late``), no request was
  refused and one of tile 13 waited 6,743 cycles, with the same figures
  before and after the target NI changes, so that wait came from the mesh.
  That load has not been run with the age grades.
* The wait bound of an M_RSP head in the router chapter holds only while
  that head requests its output in every cycle and no other input sends
  M_RSP to the same output. A mesh input that also holds M_REQ flits picks
  its two memory VCs in turn, and several response streams at one output
  share it in round robin. No bound has been shown for those cases. Found by
  reasoning, not tested.
* An input registers the unicast drop decision of each VC head a cycle
  before it uses it. When a neighbour's link fails, that neighbour's
  exported C bits change at once, so one head can pass on the decision of
  the cycle before. It then carries no lookahead port, or a U-turn, and the
  next router drops and logs it instead of this one. A router in drain
  exclude can also hold heads across a commit, and there one decision can
  be a cycle old, on flits that the old bits routed anyway. Found by
  reasoning, not tested.
* ``mrsp_behind_mreq`` times the responses of one controller through an
  output that line requests to a hot controller share, and passes on the
  2x2 and 4x4 meshes (``MESH_X=4 MESH_Y=4 dv/tb/run.sh mrsp_behind_mreq``,
  seed 1). On the 4x4 mesh the longest response took 17 cycles at the reset
  quotas, 18 with only the tiles through the shared output sending and 14
  with the quota of 4, against 11 at zero load and a limit of 109. The
  requests through the shared output never filled it in every cycle in
  those runs, so the test does not reach the router chapter's bound. It has
  not run on the 8x8 mesh, where a long backlog could fill that output.
* A stamp wraps after 32,768 cycles, so an M_REQ head that has been in the
  network longer reads as young and falls to grade 0. Its tile NI entry has
  timed out by then. Found by reasoning, not tested.
* With the age grades, ``mem_hot`` on the 4x4 mesh (seed 1) completed 9.5%
  fewer bursts than without them (11,043 against 12,200, see the router
  chapter). The cause has not been traced. One possible cause, found by
  reasoning and not checked, is that far tiles now take a larger share of
  the GRANTs, and an entry that the target NI reserves for a GRANT stays
  idle for the longer round trip of its resend.
* ``make equiv`` has not completed a run, so the split of ``ynk_input_unit``
  into three modules is shown only by ``make test-router``,
  ``test-router_small``, ``test-alloc``, ``test-link``, ``test-mesh`` and
  ``elab``, which pass. Earlier forms of the check were stopped. With the
  router flattened, the partition step of eqy ran for more than 14 minutes.
  With the router hierarchy kept, it formed 79,348 partitions of one proof
  each, and with every module merged into one partition it crashed. The
  committed form, which proves only the input units, also crashes in the
  partition step (signal 11), while it merges the bits of the pick
  arbiter's key input, which moved from ``g_lt_pick.u_pick`` to ``u_pick``.
  ``make equiv-product`` has not been run. Since the port identity of the
  input unit became a pin (``in_port``), the reference input unit that the
  check reads from ``EQUIV_BASE`` no longer fits the router, which connects
  that pin and sets no ``IN_PORT``, so the check needs a newer base before it
  can run again.
* The router treats a C_SNP head without BCAST as a unicast on the snoop VC,
  which can interleave with a broadcast that takes the VC in the same cycle.
  The tile NI sets BCAST on every C_SNP flit, so this cannot happen in the
  block, and the router proof assumes BCAST on C_SNP.
* Two mutants are waived rather than killed or proved, M40 and M66, because
  each changes only the reset value of a register that is loaded before it
  is read, and eqy cannot use reset values there (``doc/mutants.rst``).
* ``make mutants`` does not fit its share of the two-core CI budget (about
  10 to 12 minutes), by the processor times in ``doc/testbench.rst``. The
  unit testbenches (``cfg``, ``router``, ``xni``, ``tni``, ``tni_axi``)
  cannot run one named test, so their rows run the suite up to the test
  that fails, and the cycle watchdog stays at four times the baseline.
* The ``bcast`` test runs in Icarus Verilog, because only a simulator with
  X values sees the adder tree of the member count read outside its array
  (mutant M39). Verilator folds such an index back into the array without
  a warning at run time, so the same kind of fault elsewhere in the RTL
  would go unseen by the Verilator testbenches.
