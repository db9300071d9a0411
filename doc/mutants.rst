Mutation testing
================

A mutant is a deliberate one-line fault in the RTL. It is applied to a copy
of ``rtl/`` and ``dv/`` under ``build/mutants/<id>/`` and never to the product
RTL, and the unit test named for it must fail. Every mutant is kept in one
table, ``dv/mutants/mutants.tsv``, with its file, line, old text, new text and
test. The table holds 30 rows over the units ``cfg``, ``xni``, ``router``,
``link`` and ``tni``.

Drawing the lines
-----------------

``dv/mutants/draw.py`` reads every ``.v`` file under ``rtl/<unit>/`` and keeps
the logic lines, which are continuous assignments, statements in ``always``
blocks, ``if`` conditions and the continuation lines of their expressions.
Comments, declarations, instance connections, ``begin``/``end`` and case
labels are skipped, and so are tie-offs of unused bits. A line is control
logic when it is an ``if`` condition, holds an equality test or a logical
AND or OR, or assigns a signal whose name marks a handshake, state, counter,
pointer, grant or enable. Every other line is datapath.

The 30 rows are split over the units in proportion to their logic lines, and
half of them are control lines. For each unit and kind, GNU ``shuf`` picks the
lines. Its ``--random-source`` file is generated from SHA-256 of the fixed seed
(20261220) and the draw's tag, so a draw on the same RTL gives the same table.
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

The draw runs once. When the table exists, ``draw.py`` refuses to draw again,
and ``draw.py --add N`` appends N new rows on lines that are not yet in the
table. A row is removed only when its mutant does not build or its line is
gone, and the ids of removed rows are not reused.

Each row names one test. Router files are tested by ``dv/unit/router``, except
``ynk_vc_sw_alloc.v`` and ``ynk_prio_rr.v``, which go to ``dv/unit/alloc``.
Tile NI files go to ``dv/unit/tni_axi`` when they belong to the AXI side
(``ynk_tni_axi*.v`` and ``ynk_tni_regulator.v``) and to ``dv/unit/tni``
otherwise. The other units have one test each.

Running mutants
---------------

CI runs the rows marked ``active`` with ``make mutants``, which calls::

   python3 dv/mutants/run.py

You can also select units or rows, and ``--jobs 1`` runs one build or test
at a time instead of two::

   python3 dv/mutants/run.py --units cfg xni --jobs 1
   python3 dv/mutants/run.py --ids M01 M04

Each unit test is built once for all of its mutants. The script copies
``rtl/`` and ``dv/`` to ``build/mutants/<test>/``, finds each row's old text
on its stated line (or on exactly one other line, after edits above it), and
rewrites that line so that the mutant number picks the new or the old text at
run time. An assignment keeps its left-hand side and an ``if`` keeps its body,
as in this rewrite of M12::

   wire [3:0] own_conn = (ynk_mutant_pkg::id == 12) ? ((own_net[`YNK_NR_C]) | 1'b1) : (own_net[`YNK_NR_C]);

The package ``dv/mutants/ynk_mutant_pkg.sv`` reads the number from the
plusarg ``+ynk_mutant=N``. The copy is built with Verilator and its C++ is
compiled at ``-O0``, because the compile takes minutes and a test runs in
seconds. The test is then run once with ``+ynk_mutant=0``, which is the
unmutated baseline, and once for each of its mutants. A mutant of a test
whose baseline fails gets no verdict. A row whose line is neither a whole
assignment nor an ``if`` condition, and every row of a copy that does not
build, is built on its own under ``build/mutants/<id>/`` with the plain new
text. The option ``--separate`` builds every selected row that way.

The script binds ``dv/mutants/ynk_mutant_watchdog.sv`` into the testbench top.
It counts the cycles of ``clk`` in the baseline and stops a mutant run at
four times that count with a FAIL line, so a mutant that hangs the test is
killed in seconds instead of at the testbench's own watchdog.

A waived row that survives is checked again every time. The script applies
the mutant to ``build/mutants/<id>/`` and runs ``dv/mutants/<id>.eqy`` with
eqy, and the waiver holds only when eqy proves the two designs equivalent.
At most two rows may carry a waiver.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Result
     - Meaning
   * - killed
     - the test reports a failed check, a watchdog fires, or an assertion
       fails
   * - survived
     - the test ends with ``N passed, 0 failed``, or a waiver is not proven
   * - waived
     - survived, and eqy proves the mutant equivalent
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
and ``N passed, N failed``, where only killed mutants pass and waived ones are
not counted. It exits non-zero when any selected mutant fails.

A unit joins CI when its own tests pass and none of its mutants survives.
You then mark its rows active with ``python3 dv/mutants/draw.py --ready UNIT``,
which changes nothing but the status column.

Results
-------

You can reproduce these results with ``make mutants``. The last run of all
30 rows ended with ``29 passed, 0 failed``. 29 mutants are killed, M26 is
waived, and no row failed to build or lost its line. The run used two jobs on
an 8-core machine shared with other builds, which kept the load average near
20, and took 1,542 s in all. Each test was built once, and its build with the
unmutated run took the time below. The load slowed the cfg and router builds
most, because on a lightly loaded machine they take about 90 s and 200 s.

.. list-table::
   :header-rows: 1
   :widths: 30 20 20 30

   * - Test
     - Mutants
     - Baseline cycles
     - Build and baseline (s)
   * - cfg
     - 5
     - 30,100
     - 999
   * - xni
     - 5
     - 17,250
     - 145
   * - router
     - 5
     - 11,797
     - 1,147
   * - link
     - 3
     - 62,672
     - 78
   * - tni
     - 6
     - 12,918
     - 159
   * - tni_axi
     - 6
     - 58,335
     - 106

The seconds of each row below are its run, or its proof for the waived row.

.. list-table::
   :header-rows: 1
   :widths: 7 31 10 16 9 10 17

   * - Id
     - Line
     - Kind
     - Operator
     - Test
     - Result
     - Seconds
   * - M01
     - ``ynk_cfg_node.v:258``
     - control
     - drop_term
     - cfg
     - killed
     - 11
   * - M02
     - ``ynk_reconf_seq.v:176``
     - control
     - stuck_at
     - cfg
     - killed
     - 11
   * - M03
     - ``ynk_cfg_node.v:147``
     - control
     - constant_step
     - cfg
     - killed
     - 11
   * - M04
     - ``ynk_cfg_node.v:126``
     - data
     - stuck_at
     - cfg
     - killed
     - 11
   * - M05
     - ``ynk_part_ctrl.v:386``
     - data
     - stuck_at
     - cfg
     - killed
     - 11
   * - M06
     - ``ynk_xni_pack.v:100``
     - control
     - swap_and_or
     - xni
     - killed
     - 22
   * - M07
     - ``ynk_target_ni.v:353``
     - control
     - invert_condition
     - xni
     - killed
     - 15
   * - M08
     - ``ynk_target_ni.v:304``
     - control
     - stuck_at
     - xni
     - killed
     - 6
   * - M09
     - ``ynk_xni_wdata.v:106``
     - data
     - stuck_at
     - xni
     - killed
     - 22
   * - M10
     - ``ynk_xni_grant.v:176``
     - data
     - stuck_at
     - xni
     - killed
     - 18
   * - M11
     - ``ynk_output_unit.v:76``
     - control
     - invert_condition
     - router
     - killed
     - 0
   * - M12
     - ``ynk_route_compute.v:60``
     - control
     - stuck_at
     - router
     - killed
     - 1
   * - M13
     - ``ynk_router.v:533``
     - control
     - stuck_at
     - router
     - killed
     - 6
   * - M14
     - ``ynk_route_compute.v:47``
     - data
     - stuck_at
     - router
     - killed
     - 6
   * - M15
     - ``ynk_router.v:205``
     - data
     - stuck_at
     - router
     - killed
     - 6
   * - M16
     - ``ynk_link_rx.v:229``
     - control
     - invert_condition
     - link
     - killed
     - 0
   * - M17
     - ``ynk_link_tx.v:255``
     - control
     - constant_step
     - link
     - killed
     - 6
   * - M18
     - ``ynk_link_rx.v:250``
     - data
     - stuck_at
     - link
     - killed
     - 0
   * - M19
     - ``ynk_tni_axi_table.v:333``
     - control
     - stuck_at
     - tni_axi
     - killed
     - 7
   * - M20
     - ``ynk_tni_inject.v:104``
     - control
     - stuck_at
     - tni
     - killed
     - 2
   * - M21
     - ``ynk_tni_stream_out.v:238``
     - control
     - stuck_at
     - tni
     - killed
     - 4
   * - M22
     - ``ynk_tni_stream_local.v:34``
     - control
     - stuck_at
     - tni
     - killed
     - 4
   * - M23
     - ``ynk_tni_stream_out.v:207``
     - data
     - constant_step
     - tni
     - killed
     - 1
   * - M24
     - ``ynk_tni_axi_intake.v:309``
     - data
     - stuck_at
     - tni_axi
     - killed
     - 6
   * - M25
     - ``ynk_tni_axi_split.v:182``
     - data
     - stuck_at
     - tni_axi
     - killed
     - 6
   * - M26
     - ``ynk_tni_axi_inject.v:350``
     - data
     - stuck_at
     - tni_axi
     - waived
     - 168
   * - M27
     - ``ynk_tni_axi_intake.v:295``
     - data
     - stuck_at
     - tni_axi
     - killed
     - 13
   * - M28
     - ``ynk_tni_axi_rchan.v:97``
     - data
     - stuck_at
     - tni_axi
     - killed
     - 5
   * - M29
     - ``ynk_tni_stream_out.v:161``
     - data
     - stuck_at
     - tni
     - killed
     - 2
   * - M30
     - ``ynk_tni_stream_out.v:195``
     - data
     - stuck_at
     - tni
     - killed
     - 1

Tests for the former survivors
------------------------------

Six mutants survived the first run. Each now fails a directed test in its
unit testbench, with expected values from the interface or unit chapter. All
six tests pass on the product RTL.

.. list-table::
   :header-rows: 1
   :widths: 8 22 70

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

Waived mutant
-------------

M26 forces bit 0 of the destination row of a memory request to one. That bit
is always one, because every controller sits on an odd row, so no test can
tell the mutant apart. Every run proves it with eqy (``dv/mutants/M26.eqy``,
temporal induction of depth 1 on each partition of ``ynk_tni_axi_inject``).
One more row may be waived.
