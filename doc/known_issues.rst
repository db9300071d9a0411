Known issues
============

This is the one list of failing tests, missed targets and features that are
not built yet. A failing test stays in its suite and is listed in
``dv/known_failures.txt`` as well, so it is reported as a known failure and
does not fail ``make test``.

Failing tests
-------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Reason
   * - configurator ``every_router_fault_bypassed``
     - 22 of the 64 single failed routers of the memory network have no bypass
       within the current routing bits. The configurator shows that a separate
       routing bundle for M_RSP bypasses all 64 (``python3
       dv/config/ynk_bypass.py --class-bundles``), but the RTL does not have
       that bundle yet.
   * - top ``same_line``
     - A read accepted in the same cycle as a write to its line returns the
       old data, while the interface chapter orders the write first.

Missed targets
--------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Target
     - Status
   * - Uniform random traffic at 0.3 flits per node per cycle accepted in
       full
     - The top-level ``uniform`` test on the 8x8 top level (``make
       test-full``) accepts 0.204 of the 0.300 flits per node per cycle it
       offers (19,575 of 28,847 flits in its window). The same test passes on
       the 2x2 top level, and the 8x8 mesh without NIs delivers the full
       load, so the limit lies in the NIs. The cause has not been found.
   * - 480 MHz at the slow corner
     - ``make synth-router-m1`` shows the router about 0.57 ns short after the
       first fix (L and M picks registered). The worst paths end in the link
       receiver's sideband register, through the M input's request, an output
       arbiter and another input's credit return. The fixes are described in
       the implementation chapter. The tile NI and the target NI meet the
       clock. The router without the M port and the configuration fabric have
       not been timed.
   * - ``make pnr``
     - Not run. The reduced router is 59,349 cells. The 2x2 mesh with its
       NIs does not fit under 60,000 cells, because the NIs accept only
       256-bit flit and data widths.
   * - Isolation (3% change in the other partition's saturation throughput)
     - No test yet.
   * - Reconfiguration under load within 2,000 cycles
     - Only the configuration unit test runs the sequence, with idle bits
       driven by its testbench. No top-level test yet. If every class is
       saturated toward one tile at once, no drain order fits in 2,000
       cycles, and the sequence aborts at its drain timeout. The reset value
       of DRAIN_TIMEOUT (1,024 cycles) is below the worst snoop step (1,449
       cycles), so firmware must program at least 1,536.

Not built or not run
--------------------

* Partition shapes that one deroute port per router cannot route, such as the
  13-tile path from (1,0), the snake, and 15 of 200 random partitionings. The
  configurator reports each one. In the ``bypass_router_3_3`` case the domain
  network is split into two partitions (rows 0 to 3 and 4 to 7).
* The 8x8 top-level testbench and the 8x8 mesh testbench take tens of minutes
  to build, so ``make test`` runs the top level on the 2x2 mesh and the mesh
  tests on 4x4. ``make test-full`` runs both at 8x8 and is not part of CI.
  The top-level tests ``coherence``, ``quota_two_part`` and ``reconf_bcast``
  load 8x8 configuration cases and run only there.
* Top-level tests still to be written: isolation, reconfiguration under load,
  opposing broadcasts, repartition with a held request, drain exclude, and
  uniform traffic with bit errors (the mesh test covers bit errors).
* Formal proofs are bounded (link pair to depth 15, single router to depth
  10) and leave out liveness, link failure and NI resets. The 2x2 mesh proof
  is not written. ``make formal`` is not part of CI yet.
* Mutants: 6 of the 30 survive (M01, M04, M08, M12, M17, M23) and each needs
  a test, as the mutants chapter describes. ``make mutants`` is not part of
  CI until they are killed.
* Coverage measurement (``make coverage``) is not built.
* ``make elab`` reads the router and the top level at 2x2, not at 8x8.
  Yosys elaborates every instance as its own module, and the 8x8 mesh alone
  ran for over ten minutes without finishing. The 2x2 top holds every module
  kind and the same generate loops. ``make lint`` checks the 8x8 top.
* The fault log and isolation are tested in the configuration unit test only.
* The target NI node's STATUS bit 4 (NI in reset) always reads 0, because the
  fabric has no input for the target NI reset.
* A router proof failed when a C_SNP head without BCAST was allowed, which
  the flit format rules out. The cause was not confirmed.
