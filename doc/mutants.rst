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

To run the rows of every unit marked ``active``, the set that CI runs, use::

   python3 dv/mutants/run.py

You can also select units or rows::

   python3 dv/mutants/run.py --units cfg xni --jobs 1
   python3 dv/mutants/run.py --ids M01 M04

For each test, the script first builds and runs it on an unmutated copy. A
mutant of a test that does not pass unmutated gets no verdict. It then copies
``rtl/`` and ``dv/`` for each mutant, checks that the old text is on the
stated line (or on exactly one other line, after edits above it), replaces
it, and builds and runs the test with Verilator. Two mutants are built at
once. Each result is printed as it arrives and written to
``build/mutants/results_<selection>.tsv``.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Result
     - Meaning
   * - killed
     - the test reports a failed check, its cycle watchdog fires, or an
       assertion fails
   * - survived
     - the test ends with ``N passed, 0 failed``
   * - waived
     - survived, and the row's waiver column gives the reason
   * - not built
     - Verilator did not build the copy, which is not a kill
   * - line gone
     - the old text is no longer in the file
   * - no verdict
     - a wall-clock time-out, a crash, or no summary line, which is not a kill

The script ends with ``N killed, N survived, N not built`` and
``N passed, N failed``, where only killed mutants pass and waived ones are
not counted. It exits non-zero when any selected mutant fails. At most two
rows may carry a waiver, and each waiver must be a survivor that is shown to
be equivalent.

A unit joins CI when its own tests pass and none of its mutants survives.
You then mark its rows active with ``python3 dv/mutants/draw.py --ready UNIT``,
which changes nothing but the status column.

Results
-------

Every unit's own tests passed unmutated, so the rows of all five units are
marked active. The table below was produced by these runs, each of which
checked its unmutated tests first::

   python3 dv/mutants/run.py --units cfg xni --jobs 1
   python3 dv/mutants/run.py --units link --jobs 1
   python3 dv/mutants/run.py --ids M19 M24 M25 M26 M27 M28 --jobs 1
   python3 dv/mutants/run.py --ids M20 M21 M22 M23 M29 M30 --jobs 1
   python3 dv/mutants/run.py --ids M11 M12 M13 M14 M15 --jobs 1

The ``cfg`` and ``xni`` rows were run before the C++ compile was set to
``-O0``. Summed over these runs, 23 mutants are killed, one is waived as
equivalent and six survive, which is ``23 passed, 6 failed``. A run of the
whole table therefore fails until the six survivors have tests. No mutant
failed to build and no line is gone.

.. list-table::
   :header-rows: 1
   :widths: 8 40 12 18 12 10

   * - Id
     - Line
     - Kind
     - Operator
     - Test
     - Result
   * - M01
     - ``ynk_cfg_node.v:258``
     - control
     - drop_term
     - cfg
     - survived
   * - M02
     - ``ynk_reconf_seq.v:176``
     - control
     - stuck_at
     - cfg
     - killed
   * - M03
     - ``ynk_cfg_node.v:147``
     - control
     - constant_step
     - cfg
     - killed
   * - M04
     - ``ynk_cfg_node.v:126``
     - data
     - stuck_at
     - cfg
     - survived
   * - M05
     - ``ynk_part_ctrl.v:386``
     - data
     - stuck_at
     - cfg
     - killed
   * - M06
     - ``ynk_xni_pack.v:100``
     - control
     - swap_and_or
     - xni
     - killed
   * - M07
     - ``ynk_target_ni.v:353``
     - control
     - invert_condition
     - xni
     - killed
   * - M08
     - ``ynk_target_ni.v:304``
     - control
     - stuck_at
     - xni
     - survived
   * - M09
     - ``ynk_xni_wdata.v:106``
     - data
     - stuck_at
     - xni
     - killed
   * - M10
     - ``ynk_xni_grant.v:176``
     - data
     - stuck_at
     - xni
     - killed
   * - M11
     - ``ynk_output_unit.v:76``
     - control
     - invert_condition
     - router
     - killed
   * - M12
     - ``ynk_route_compute.v:60``
     - control
     - stuck_at
     - router
     - survived
   * - M13
     - ``ynk_router.v:533``
     - control
     - stuck_at
     - router
     - killed
   * - M14
     - ``ynk_route_compute.v:47``
     - data
     - stuck_at
     - router
     - killed
   * - M15
     - ``ynk_router.v:205``
     - data
     - stuck_at
     - router
     - killed
   * - M16
     - ``ynk_link_rx.v:229``
     - control
     - invert_condition
     - link
     - killed
   * - M17
     - ``ynk_link_tx.v:252``
     - control
     - constant_step
     - link
     - survived
   * - M18
     - ``ynk_link_rx.v:250``
     - data
     - stuck_at
     - link
     - killed
   * - M19
     - ``ynk_tni_axi_table.v:333``
     - control
     - stuck_at
     - tni_axi
     - killed
   * - M20
     - ``ynk_tni_inject.v:104``
     - control
     - stuck_at
     - tni
     - killed
   * - M21
     - ``ynk_tni_stream_out.v:238``
     - control
     - stuck_at
     - tni
     - killed
   * - M22
     - ``ynk_tni_stream_local.v:34``
     - control
     - stuck_at
     - tni
     - killed
   * - M23
     - ``ynk_tni_stream_out.v:207``
     - data
     - constant_step
     - tni
     - survived
   * - M24
     - ``ynk_tni_axi_intake.v:309``
     - data
     - stuck_at
     - tni_axi
     - killed
   * - M25
     - ``ynk_tni_axi_split.v:182``
     - data
     - stuck_at
     - tni_axi
     - killed
   * - M26
     - ``ynk_tni_axi_inject.v:350``
     - data
     - stuck_at
     - tni_axi
     - waived
   * - M27
     - ``ynk_tni_axi_intake.v:295``
     - data
     - stuck_at
     - tni_axi
     - killed
   * - M28
     - ``ynk_tni_axi_rchan.v:97``
     - data
     - stuck_at
     - tni_axi
     - killed
   * - M29
     - ``ynk_tni_stream_out.v:161``
     - data
     - stuck_at
     - tni
     - killed
   * - M30
     - ``ynk_tni_stream_out.v:195``
     - data
     - stuck_at
     - tni
     - killed

Surviving mutants
-----------------

Each surviving mutant shows a check that its unit test lacks. The test
described for each one belongs in that unit's testbench, with its expected
values taken from the interface chapter.

.. list-table::
   :header-rows: 1
   :widths: 8 30 62

   * - Id
     - Fault
     - Missing test
   * - M01
     - ``ynk_cfg_node`` takes a router event while its slot is full
     - Raise two router events with different codes at node 33 on
       consecutive cycles, so the second arrives before the controller has
       read the first. The log must hold only the first code, and
       EVENT_LOST of node 33 must read 1. The mutant overwrites the first
       event and loses no count.
   * - M04
     - a WIN_LIMIT_HI write clears the whole shadow limit
     - After reset, write 0x12 to WIN_LIMIT_HI of one node and read back the
       shadow WIN_LIMIT_HI and WIN_LIMIT_LO (0x12 and 0xFFFFFFFF expected).
       After a reconfiguration the node's active window limit must be
       {0x12, 0xFFFFFFFF}.
   * - M08
     - the target NI free-entry count has bit 0 stuck at 1
     - Hold every B and R at the controller model until all 64 entries are
       taken, then send one more request so it gets RETRY. No GRANT may
       leave while the table is full. Release one response and expect
       exactly one GRANT. With two entries free and two grants live, no
       third GRANT may leave.
   * - M12
     - route compute never sees the N connectivity bit clear
     - Clear C[N] in the router's own memory bundle and inject a head whose
       LA_PORT is N. The whole packet must be dropped with its credits
       returned, YNK_EVT_CONN_DROP logged, and nothing sent on the N
       output. The present test covers another port only.
   * - M17
     - the neighbour heartbeat timer resets to all ones
     - Program a heartbeat timeout H (4H cycles), and after reset drive good
       sideband words every cycle with HBEAT held at 0. ``nbr_dead`` must
       rise exactly one cycle after the 4H-th good word. The mutant is one
       word late, so the check must be cycle exact.
   * - M23
     - the stream output prefers the local source first after reset
     - In the first cycle after reset, offer a network C_RSP message in the
       eject buffer and a local completion at the same time. The network
       message must reach the tile first. The tile NI chapter must state this
       order before the test can expect it.

M26 is waived. It forces bit 0 of the destination row of a memory request to
one, and that bit is always one because every controller sits on an odd row.
eqy proves the mutated ``ynk_tni_axi_inject`` equivalent to the original.
You can repeat the proof after ``run.py --ids M26`` with::

   eqy -f -d build/mutants/eqy_M26 dv/mutants/M26.eqy
