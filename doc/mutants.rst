Mutation testing
================

A mutant is a deliberate one-line fault in the RTL, a planted test bug. It is
applied to a copy of ``rtl/`` and ``dv/`` under ``build/mutants/`` and never
to the product RTL, and the test named for it must fail. Every mutant is kept
in one table, ``dv/mutants/mutants.tsv``, with its file, line, old text, new
text and test. The table holds 98 rows.

Drawing the lines
-----------------

``dv/mutants/draw.py`` reads the RTL and keeps the logic lines, which are
continuous assignments, statements in ``always`` blocks, ``if`` conditions and
the continuation lines of their expressions. Comments, declarations, instance
connections, ``begin``/``end`` and case labels are skipped, and so are
tie-offs of unused bits. A line is control logic when it is an ``if``
condition, holds an equality test or a logical AND or OR, or assigns a signal
whose name marks a handshake, state, counter, pointer, grant or enable. Every
other line is datapath.

GNU ``shuf`` picks the lines. Its ``--random-source`` file is generated from
SHA-256 of the fixed seed (20261220), the number of the first new row and the
draw's tag, so a draw on the same RTL and the same table gives the same rows.
``shuf`` then picks one operator among those that apply to the line, and one
place on the line where the operator applies.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Operator
     - Change
   * - invert_condition
     - ``if (c)`` becomes ``if (!(c))``
   * - swap_eq_ne
     - ``==`` and ``!=`` are swapped
   * - swap_lt_le
     - ``<`` and ``<=``, or ``>`` and ``>=``, are swapped in an expression
   * - swap_and_or
     - ``&&`` and ``||``, or binary ``&`` and ``|``, are swapped
   * - swap_plus_minus
     - binary ``+`` and ``-`` are swapped (not inside a part select)
   * - constant_step
     - a literal moves by one (a single bit is flipped)
   * - drop_term
     - one operand of an AND or OR is removed
   * - stuck_at
     - the right-hand side is forced to zero (``& 1'b0``) or bit 0 to one
       (``| 1'b1``), never on a constant right-hand side

The first 30 rows (M01 to M30) were drawn in one run over the units ``cfg``,
``xni``, ``router``, ``link`` and ``tni``, split in proportion to their logic
lines, half of them control lines. Later rows are drawn per unit with
``draw.py --place PLACE --add N``, which draws N lines of one place, half of
them control lines where the place has enough. A place is a set of files, some
with a filter on the line text, and the test that must catch its mutants.

.. list-table::
   :header-rows: 1
   :widths: 14 50 12 24

   * - Place
     - Files
     - Test
     - Rows
   * - tree_route
     - ``rtl/common/ynk_tree_route.v``
     - router
     - M31 to M35
   * - bcast
     - ``rtl/tni/ynk_tni_bcast.v``
     - bcast
     - M36 to M40
   * - regulator
     - ``rtl/tni/ynk_tni_regulator.v``
     - tni_axi
     - M41 to M45
   * - fault
     - ``ynk_cfg_log.v``, and the lines of ``ynk_part_ctrl.v`` that name
       events, isolation, failed links, the interrupt, the log, the timestamp
       or the abort record
     - cfg
     - M46 to M50
   * - reconf
     - ``rtl/cfg/ynk_reconf_seq.v``
     - cfg
     - M51 to M55
   * - cfg_node
     - ``rtl/cfg/ynk_cfg_node.v``
     - cfg
     - M56 to M60
   * - link
     - ``rtl/link/*.v``
     - link
     - M61 to M65
   * - quota
     - ``ynk_xni_grant.v``, and the lines of ``ynk_target_ni.v`` and
       ``ynk_xni_table.v`` that name quotas, the pool, eligibility, the
       partition counts, admission, refusal, grants, reclaims or freed
       entries
     - xni
     - M66 to M70
   * - top
     - ``rtl/top/*.v``, and the configuration paths ``ynk_cfg_fabric.v``,
       ``ynk_cfg_tree.v``, ``ynk_cfg_down_stage.v``,
       ``ynk_cfg_reduce_stage.v`` and ``ynk_xni_node.v``
     - top
     - M71 to M80, M86
   * - output
     - ``rtl/router/ynk_crossbar.v``, ``rtl/router/ynk_output_unit.v``
     - router
     - M81 to M85

The rows above were drawn by these commands, in this order, each on the RTL
and table that the one before left::

   python3 dv/mutants/draw.py --place tree_route --add 5
   python3 dv/mutants/draw.py --place bcast --add 5
   python3 dv/mutants/draw.py --place regulator --add 5
   python3 dv/mutants/draw.py --place fault --add 5
   python3 dv/mutants/draw.py --place reconf --add 5
   python3 dv/mutants/draw.py --place cfg_node --add 5
   python3 dv/mutants/draw.py --place link --add 5
   python3 dv/mutants/draw.py --place quota --add 5
   python3 dv/mutants/draw.py --place top --add 10
   python3 dv/mutants/draw.py --place output --add 5
   python3 dv/mutants/draw.py --place top --add 1

The broadcast rows were drawn against the ``tni`` test and now name the
``bcast`` test, which catches all of them in a second. The last top row
brings the top level back to ten rows after the removal of M74. Every draw
of the output place fell on ``ynk_output_unit.v``, because the crossbar has
few logic lines.

Rows M87 to M99 were not drawn but placed by hand, each with a one-line slip
on a line that keeps the last outputs low in reset, clears the EVENT record
on a read, resets the reset epoch detector, logs a snoop trim or registers
the M port reset and drain exclude of a target NI. Their unit column names
the unit of their file, so ``--units`` selects them with the drawn rows.

.. list-table::
   :header-rows: 1
   :widths: 8 30 42 20

   * - Id
     - File
     - Fault
     - Test
   * - M87
     - ``ynk_tni_axi.v``
     - RLAST is not masked by RVALID
     - tni_axi
   * - M88
     - ``ynk_tni_stream_out.v``
     - TLAST is not masked by the reset
     - tni
   * - M89
     - ``ynk_xni_wdata.v``
     - WLAST keeps its value in reset
     - xni
   * - M90
     - ``ynk_cfg_node.v``
     - an EVENT read keeps the event data
     - cfg
   * - M91
     - ``ynk_xni_node.v``
     - an EVENT read keeps the event code
     - cfg
   * - M92
     - ``ynk_cfg_node.v``
     - the epoch detector is reset to ``tile_rst_n``
     - cfg
   * - M93
     - ``ynk_input_unit.v``
     - trim reasons 3 and 4 are swapped
     - router
   * - M94
     - ``ynk_input_unit.v``
     - a trim is never marked as logged
     - router
   * - M95
     - ``ynk_input_unit.v``
     - a consumed head does not clear the logged trim
     - router
   * - M96
     - ``ynk_route_compute.v``
     - a set trimmed for both reasons logs CONN_DROP
     - router
   * - M97
     - ``ynk_input_route.v``
     - a port of a registered set lost to a failed link is not a trim
     - router
   * - M98
     - ``ynk_noc_top.v``
     - the M port reset leaves out drain exclude
     - top:xni_exclude
   * - M99
     - ``ynk_noc_top.v``
     - the target NI never sees drain exclude
     - top:xni_exclude

When the table exists, ``draw.py`` without ``--add`` refuses to draw again.
A row is removed only when its mutant does not build or its line is gone, and
the ids of removed rows are not reused. When an edit above a row moves its
line, ``run.py`` finds the old text on exactly one other line of the file and
mutates that line. The line column is brought up to date after RTL changes.

Running mutants
---------------

CI runs the rows marked ``active`` with ``make mutants``, which calls::

   python3 dv/mutants/run.py

You can also select places or rows, and ``--jobs 1`` runs one build or test
at a time instead of two::

   python3 dv/mutants/run.py --units cfg xni --jobs 1
   python3 dv/mutants/run.py --ids M01 M04

Each test is built once for all of its mutants. The script copies ``rtl/`` and
``dv/`` to ``build/mutants/<test>/`` and rewrites each row's line so that the
mutant number picks the new or the old text at run time. An assignment keeps
its left-hand side, an ``if`` keeps its body, and a continuation line chooses
between the innermost parenthesized groups that hold the change, as in this
rewrite of M12::

   wire [3:0] own_conn = (ynk_mutant_pkg::id == 12) ? ((own_net[`YNK_NR_C]) | 1'b1) : (own_net[`YNK_NR_C]);

The package ``dv/mutants/ynk_mutant_pkg.sv`` reads the number from the
plusarg ``+ynk_mutant=N``. The copy is built with Verilator and one C++ job,
at ``-O0``, because the compile costs more than the short runs gain. The
``cfg``, ``xni`` and ``router`` copies are the exception and are built at
``-O1``, because each of their rows simulates tens of thousands of cycles. Loops of
more than 1,000 statements are kept as loops (``--unroll-stmts 1000``), as in
``make test``, which shortens the compile of the testbenches whose tasks are
inlined into loops. The construction code is compiled at ``-O0`` in every
copy. The test is run once with ``+ynk_mutant=0``, the unmutated baseline, and once for each
of its mutants. Two builds or runs go at a time, the longest builds first. A
mutant of a test whose baseline fails gets no verdict.

A row whose change cannot be put behind the switch (a generate condition, or
an operator at the end of a continuation line) is built on its own under
``build/mutants/<id>/`` with the plain new text. If Verilator rejects the
switched copy, the rows on the lines it names are moved to their own builds
and the copy is built again. The option ``--separate`` builds every selected
row on its own. A row with an equivalence proof (below) is left out of the
shared copy, and its test is built on its own only when the proof fails.

The tests are the unit testbenches (``cfg``, ``xni``, ``router``, ``link``,
``tni``, ``tni_axi``, ``bcast``) and the 2x2 top level (``top``), built like
``dv/tb/run.sh`` with ``MESH_X=2 MESH_Y=2``. The ``bcast`` test
(``dv/unit/bcast/tb_bcast.v``, also ``make test-bcast``) checks the member
count of the broadcast unit at 8x8 in Icarus Verilog. Icarus keeps X values,
so a read outside the adder tree's array spoils the count, where Verilator
folds the index back into the array. Each ``bcast`` row is built on its own
with the plain new text, because the build takes under a second.

A top row runs the tests ``regs``, ``fault_log``, ``quota_two_part`` (with
the case ``two_rows_2x2.apb``), ``reset_ctrl``, ``reconf_exclude`` and
``grant_reclaim``, ``reset_status`` and ``xni_exclude`` one after another,
and the first that fails kills it. A top row can name the test that kills it in its test column
(``top:grant_reclaim`` for M76, ``top:reset_status`` for M78 and
``top:quota_two_part`` for M86 and ``top:xni_exclude`` for M98 and M99),
and that test then runs first. The others still follow when it passes, so the verdict does not
depend on the name.

The script binds ``dv/mutants/ynk_mutant_watchdog.sv`` into the testbench top.
It counts the cycles of ``clk`` in the baseline and stops a mutant run at four
times that count with a FAIL line, so a mutant that hangs the test is killed
in seconds instead of at the testbench's own watchdog. A unit test is
stopped at its first FAIL line that names no known failure of its suite
(``dv/known_failures.txt``), and a top-level test at its FAIL line, because
the verdict is settled there and the rest of the suite would only cost time.

A row whose waiver column begins with ``equivalent:`` is proved again on
every run, before its test. The script applies the mutant to
``build/mutants/<id>/`` and runs ``dv/mutants/<id>.eqy`` with eqy on one job,
and the row passes when eqy proves the two designs equivalent. When the proof
fails, the test is built and run, and the row is killed or survives on the
test's verdict. A waiver column that begins with ``waived:`` gives the
reason for a survivor that no test and no proof can catch. At most two rows
may be waived.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Result
     - Meaning
   * - killed
     - the test reports a failed check, a watchdog fires, or an assertion
       fails
   * - equivalent
     - eqy proves the mutant equivalent, and the test is not run
   * - waived
     - survived, and the row carries a written waiver
   * - survived
     - the test ends with every check passed (for a row with an eqy script,
       after the proof failed)
   * - not built
     - Verilator did not build the copy within 2400 s, which is not a kill
   * - line gone
     - the old text is no longer in the file
   * - no verdict
     - the unmutated test does not build or fails, a run or proof exceeds
       600 s of wall-clock time, or a run ends without a summary line, none
       of which is a kill

Each result is printed as it arrives, with the seconds it took, and written
to ``build/mutants/results_<selection>.tsv``. The script ends with
``N killed, N survived, N not built``, the wall-clock time of the whole run,
and ``N passed, N failed``, where killed and equivalent rows pass and waived
rows are not counted. It exits non-zero when any selected mutant fails.

A place joins CI when its own tests pass and none of its mutants survives.
You then mark its rows active with ``python3 dv/mutants/draw.py --ready
PLACE``, which changes nothing but the status column.

Results
-------

Every place is active, and ``make mutants`` runs the 97 active rows. M97 is
pending because it survives (below). In the CI run on 3222dd2, before the
hand-placed rows, it killed 77, proved 6 equivalent (M26, M50, M79, M81, M83
and M84) and counted the 2 waived rows M40 and M66, with no survivor, no build
failure and no row without a verdict.

.. list-table::
   :header-rows: 1
   :widths: 14 14 10 62

   * - Place
     - Rows
     - Test
     - Result
   * - first draw
     - M01 to M30
     - several
     - M26 equivalent, all others killed
   * - tree_route
     - M31 to M35
     - router
     - all killed
   * - bcast
     - M36 to M40
     - bcast
     - M36 to M39 killed, M40 waived
   * - regulator
     - M41 to M45
     - tni_axi
     - all killed
   * - fault
     - M46 to M50
     - cfg
     - M46 to M49 killed, M50 equivalent
   * - reconf
     - M51 to M55
     - cfg
     - all killed
   * - cfg_node
     - M56 to M60
     - cfg
     - all killed
   * - link
     - M61 to M65
     - link
     - all killed
   * - quota
     - M66 to M70
     - xni
     - M67 to M70 killed, M66 waived
   * - top
     - M71 to M80, M86
     - top
     - M74 removed (below), M79 equivalent, all others killed
   * - output
     - M81 to M85
     - router
     - M82 and M85 killed, M81, M83 and M84 equivalent
   * - hand-placed
     - M87 to M99
     - several
     - M97 survived, all others killed (run with ``--ids``, not in CI)

Run time
--------

The testbench chapter gives the processor time of ``make mutants`` (see CI
run time there). Most of it goes into the test builds with their baselines,
the eqy proofs and the ``cfg`` rows. The ``cfg``, ``router``, ``xni``,
``tni`` and ``tni_axi`` testbenches cannot run one named test, so their rows
run the suite up to the test that fails, and the cycle watchdog stays at four
times the baseline.

Tests for the former survivors
------------------------------

These mutants survived the tests of their place when they were drawn, and
each now has a directed test in its testbench, with expected values from the
interface or unit chapter. Every
test killed its mutants and passes on the product RTL. M67 is killed by
``grant_queue_room``.

.. list-table::
   :header-rows: 1
   :widths: 10 22 68

   * - Id
     - Test
     - What it checks
   * - M01
     - cfg ``event_overrun``
     - Two router events at node 33 on consecutive cycles. The log holds only
       the first record, and EVENT_LOST of node 33 reads 1.
   * - M04
     - cfg ``limit_words``
     - A write to WIN_LIMIT_HI keeps the shadow WIN_LIMIT_LO, and a write to
       WIN_LIMIT_LO keeps WIN_LIMIT_HI.
   * - M08
     - xni ``full_table``
     - All entries are held, and a new reservation lets partition 1 pass
       every admission rule except the free-entry rule. No GRANT leaves while
       the table is full, and each freed entry gives exactly one GRANT.
   * - M12
     - router ``drops_north_conn_clear``
     - With C[N] clear in every bundle, heads for N from every input are
       dropped and logged as CONN_DROP, their credits return, and nothing
       leaves on N.
   * - M17
     - link ``dead_from_reset``
     - HBEAT is held low from reset. ``nbr_dead`` is low after 4H - 1 good
       sideband words and high after 4H (H = 20).
   * - M23
     - tni ``t_local_order``
     - The first network and local C_RSP messages after reset meet at a
       message boundary, and the network message reaches the tile first.
   * - M39
     - bcast ``member_count``
     - With the own tile at (3, 5) of the 8x8 mesh, 25 member masks (the own
       tile alone, every tile, one tile and one whole group of eight in turn,
       and eight random masks). For each, ``m_tag_none`` is set exactly when
       no other tile is a member, and a snoop completes without a timeout
       within 20 cycles of the ack of the last other member, and not before
       it.
       The expected count is the testbench's own count of the mask bits.
   * - M41
     - tni_axi ``regulator empty``
     - A read waits at the M_REQ stop while the bucket is disabled with
       depth 0. The bucket is enabled with rate 0 in the cycle the stop is
       released. The read is not injected, because the level was held at a
       cap of zero, and it leaves once the bucket is disabled.
   * - M42, M44, M45
     - tni_axi ``regulator exact``
     - The bucket is filled to a depth of 6 flits while disabled and enabled
       with rate 0. Two 32-byte reads of 3 flits each, one at a time, are
       injected, and a third waits 600 cycles, until the bucket is disabled.
   * - M49
     - cfg ``timestamp_step``
     - Three TIMESTAMP reads, the second pair one cycle further apart. Each
       difference equals the cycles the testbench counted between the reads.
   * - M53
     - cfg ``abort_prio``
     - A C_REQ step that never drains aborts at DRAIN_TIMEOUT, and
       ``rt_drain_prio`` is zero afterwards.
   * - M55
     - cfg ``reconf_cycles``
     - RECONF_CYCLES equals the cycles from the APB handshake of RECONF_CMD
       to the release of the last stop at the NIs.
   * - M63, M65
     - link ``timeout_symmetry``
     - The transmitter with its sideband dead from reset or cut after a good
       word, and the receiver with its wires dead from reset or cut after a
       heartbeat, fail after the same count of cycles without a good word
       (H = 20). The receiver's count after a cut starts a cycle later,
       because it checks the CRC in SA.
   * - M76
     - top ``grant_reclaim``
     - Quota 1 and GRANT_TIMEOUT 1 at controller 0, with four requests from
       the last tile. Every GRANT is reclaimed before a resend can use it,
       and every GRANT_RECLAIM record names the controller's node and the
       waiting tile as destination.
   * - M67
     - xni ``grant_queue_room``
     - The scenario of ``grant_queue_full`` on four other tiles. With M_RSP
       credits held, RETRY messages fill the credits and the message queue,
       and the quota of partition 1 is then raised, so a GRANT is offered
       while the queue is full. Once the credits return every request must
       complete. The testbench counts the GRANTs each tile received and the
       GRANT_RECLAIM records that name it, and at the end of every xni test
       a tile with more reclaims than GRANTs fails the test. The counts are
       compared only then, because a GRANT held behind a stop can be
       reclaimed before it arrives. With M67 the GRANTs offered at the full
       queue are lost and reclaimed, and the held requests are never
       answered, so the run also ends at the cycle watchdog.
   * - M87
     - tni_axi, every test
     - RLAST must be low in every cycle in which RVALID is low, as the tile
       NI chapter states. With M87 the last beat of a finished burst stays
       on RLAST, and the first test (``sizes``) fails.
   * - M98, M99
     - top ``xni_exclude``
     - The test in the testbench chapter. With M98 the excluded target NI
       takes a request flit, which its bound checker reports, and with M99
       the NI sends the held response while the router ignores its port, so
       the read ends with SLVERR.

M97 still survives. It drops the failed-link term from the trim flag of a
stored snoop head, which only matters when the head was picked in the cycle
before its link failed. The router test ``snoop_trim_link_fail`` fails the
only port of a waiting head, but a waiting head enters the pick only one
cycle after the failure, when the route compute flag already holds the trim.
Row M97 stays pending until a test reaches that cycle.

Equivalent and waived mutants
-----------------------------

Six mutants cannot be told apart from the product at the block's ports, and
each has an eqy script that ``run.py`` runs on every run. eqy runs temporal
induction of depth 1 on each partition.

The three scripts of the output unit (M81, M83 and M84) merge every
partition of the unit into one (``merge *`` in a ``[partition *]``
section), so eqy starts one solver run instead of one Yosys process for each
of 250 partitions. M81 then took 2 s of processor time instead of
26 s. The merged M81 script, applied to copies with M11, M82 and M85, which
change the same file and are not equivalent, failed on all three as it
must. The same section makes the partition step of eqy crash on M26, M50
and M79, so those three scripts keep their partitions.

.. list-table::
   :header-rows: 1
   :widths: 8 92

   * - Id
     - Why no test can catch it
   * - M26
     - Bit 0 of the destination row of a memory request is forced to one. That
       bit is always one, because every controller sits on an odd row.
       ``dv/mutants/M26.eqy`` proves ``ynk_tni_axi_inject``.
   * - M50
     - Bit 0 of the isolate word is forced to one. That bit belongs to the
       op code ``YNK_CTOP_WRITE``, which is 1. ``dv/mutants/M50.eqy`` proves
       the flattened ``ynk_part_ctrl`` at MESH_X = MESH_Y = 2 in about 45 s,
       with only the ports, the registers and the nets of the sequencer and
       the log matched. With every net matched, the event picker's 128
       leaves split it into about 8,000 partitions, which did not finish in
       600 s. The same script fails, as it must, on a copy that forces bit
       1 of the word instead.
   * - M79
     - The default arm of the target NI node's read mux returns 1. The
       controller's register map passes only reads of readable indices to a
       target NI node, and each of them has its own arm.
       ``dv/mutants/M79.eqy`` proves the node behind
       ``dv/mutants/ynk_mutant_xni_env.v``, which applies the map of
       ``ynk_part_ctrl``, with the nets between the map and the read mux
       left unmatched so that the map is inside the proof.
   * - M81
     - The zero extension of the returned credits in the output unit's sum
       is widened by ``2 * CW`` bits. The sum is cut back to ``SUM_W`` bits,
       so every bit that is kept is the same. ``dv/mutants/M81.eqy`` proves
       ``ynk_output_unit``.
   * - M83
     - The reset value of the output unit's VC owner port changes from 0 to
       all ones. The owner port reaches no output of the unit, and only the
       bound checker reads it, while the owner is valid.
       ``dv/mutants/M83.eqy`` proves ``ynk_output_unit``.
   * - M84
     - The reset value of the ST class changes from 0 to all ones. The class
       reaches the outputs only through ``cls_busy``, which also needs
       ``st_valid``, and reset clears ``st_valid``. ``dv/mutants/M84.eqy``
       leaves the class register unmatched, because its reset value differs,
       and puts ``cls_busy`` in one partition with ``st_valid``, so that the
       reset of ``st_valid`` is inside the induction.

M39 reads ``partial[node-step]`` in the adder tree of the member count, which
for node 0 is below the array. Verilator masks the index to the array's
three bits, so the reads land on elements 7, 6 and 4, and the mutated tree
still adds every group once. No Verilator test can see it, and the ``tni``
test did not. In Verilog the reads return X, so the ``bcast`` test in
Icarus Verilog kills it.

Two mutants change only the reset value of a register that is never read
before it is written. eqy starts both designs from any state, so it cannot
use a reset value, and these rows are waived.

.. list-table::
   :header-rows: 1
   :widths: 8 92

   * - Id
     - Reason for the waiver
   * - M40
     - A snoop slot's remaining count resets to all ones instead of zero. The
       count is read only while the slot is live, and the allocation that
       makes it live loads the count.
   * - M66
     - The registered partition pick of the grant unit resets to 1 instead
       of 0. In the first cycle after reset the registered found bit is zero,
       so no offer is made, and the last tile of every partition resets to
       the same value, so the tile pick does not change. The next cycle loads
       the pick in both designs.

Removed rows
------------

M74 inverted the generate condition ``if (PRESENT[dir])`` of the top
level's link instances. The top-level testbench reaches into those
instances by name, so the copy does not build, and the row was removed.
