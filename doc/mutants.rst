Mutants
=======

We check the unit testbenches with 30 deliberate one-line faults in the RTL. Each fault is applied to a copy of the tree, and the one test named in its row is built and run on that copy. A mutant is killed when the testbench fails, including by its own cycle watchdog. A build error, a failed preparation step of a testbench (such as the register include of the ``inu_csr`` testbench, made from the C header), a failed case generation, a missing testbench or model file, a wall-clock time-out or a missing result is no kill. The faults exist only in the copies under ``build/mutants/``, never as switches in the design.

``make mutants`` runs ``scripts/mutants.py run``, which prints one line per row and ends with ``N passed, N failed``. It runs as many rows at a time as there are cores. A row passes when its mutant is killed, or when it survives and ``dv/mutants/verdicts.tsv`` explains it, either by an eqy proof that the script runs again on the copy or by a waiver with its reason. Any other row fails the target. At most two rows may be waived. ``--units`` picks units and ``--jobs`` sets how many rows run at once.

The table
---------

``dv/mutants/mutants.tsv`` holds one row per fault: unit, kind (control or data), file, line, old text, new text and the test that must catch it. The test is one name of the test runner, matched exactly: ``unit/stg`` is the ``tb_inu_stg`` testbench alone, not the other testbenches of that folder. Every row names the unit testbench of its unit. That is the cheapest test for every row, because a unit testbench builds in a fraction of the time of the top and runs in seconds, and it kills every row that is not proved equivalent or waived. For the inu_stg rows it is the full testbench, which kills rows 5 to 8 alone. The copy is built with the options of the unit builds of ``make test``, without coverage, and every copy shares one object cache (``build/ccache``) where ccache is installed. It was committed before the first run. Later draws only add rows, and a row leaves the table only when its line is gone or its mutant does not build.

``scripts/mutants.py draw`` chose the lines. For every unit it lists the RTL lines that can carry a fault, which excludes comments, declarations, directives, assertions and lines that no operator changes. The fault of a line is the first operator of a fixed list that matches it, applied once (``==`` and ``!=`` swapped, ``&&`` and ``||`` swapped, ``<`` to ``<=``, ``>`` to ``>=``, ``>=`` to ``>``, ``+`` and ``-`` swapped, ``1'b1`` and ``1'b0`` swapped, ``!`` and ``~`` dropped, ``&`` and ``|`` swapped). On a nonblocking assignment only the right-hand side is changed. A line counts as control when it names a handshake, counter, state, flag or pointer signal, and as data otherwise. ``shuf`` with a fixed random source then picks half of each unit's share from its control lines and the rest from its data lines, rounding the control half up, so a share of three takes two control lines. The shares are four rows for inu_rx, inu_stg, inu_mrg, inu_tnr, inu_snr and inu_csr, and three for inu_mem and inu_stat.

Lines move as the RTL changes, so the script finds a row's line again by its old text, compared with whitespace collapsed. Where the text occurs more than once, the occurrence nearest to the recorded line number is taken. Each result line prints the line number that was used.

Two rows needed this after the RTL changed under them, two changed file, and one left the table:

- Row 10 (``ar_valid_q <= 1'b0;`` in inu_mem) now occurs twice. The nearest occurrence is the reset branch, which is the line that was drawn.
- Row 26 (``zone_q <= 1'b0;`` in inu_csr) was realigned by the formatter.
- Rows 24 and 26 name ``rtl/csr/inu_csr_bus.sv`` instead of ``rtl/csr/inu_csr.sv``, because the APB sequencer moved into that partition when inu_csr was partitioned. Their line text is unchanged.
- Row 20 (``zone_issue`` in inu_stat) left the table, because its line was rewritten when the statistics read was pipelined and its old text no longer exists. A later draw added row 31 in inu_stat in its place.

Verdicts
--------

.. list-table::
   :header-rows: 1

   * - Row
     - Unit
     - Kind
     - Fault
     - Verdict
   * - 1
     - rx
     - control
     - ``lng_sof && tracked_now`` to ``||``
     - killed
   * - 2
     - rx
     - control
     - reset value of ``past_eol_q`` to 1
     - equivalent, eqy
   * - 3
     - rx
     - data
     - ingress ``LONG`` to 0
     - killed
   * - 4
     - rx
     - data
     - rounding offset ``FracW - 1`` to ``FracW + 1``
     - killed
   * - 5
     - stg
     - control
     - ``h_sof || h_sol`` to ``&&``
     - killed
   * - 6
     - stg
     - control
     - short FIFO count ``-`` to ``+``
     - killed
   * - 7
     - stg
     - data
     - ``beat_go`` to 0
     - killed
   * - 8
     - stg
     - data
     - ``read_once_q`` mark to 0
     - killed
   * - 9
     - mem
     - control
     - ``aw_fire`` ``&&`` to ``||``
     - killed
   * - 10
     - mem
     - control
     - reset value of ``ar_valid_q`` to 1
     - killed
   * - 11
     - mem
     - data
     - ``rd_out_q`` decrement to increment
     - killed
   * - 12
     - mrg
     - control
     - ``take`` ``&&`` to ``||``
     - killed
   * - 13
     - mrg
     - control
     - even metric load ``take && !beat_odd`` to ``||``
     - killed (new test)
   * - 14
     - mrg
     - data
     - ``diff2_q`` ``-`` to ``+``
     - killed
   * - 15
     - mrg
     - data
     - ``var_l3_q`` ``+`` to ``-``
     - killed
   * - 16
     - snr
     - control
     - reset value of ``s0_valid_q`` to 1
     - waived
   * - 17
     - snr
     - control
     - ``step_flush`` ``&&`` to ``||``
     - killed
   * - 18
     - snr
     - data
     - row clamp ``> 4`` to ``>= 4``
     - equivalent, eqy
   * - 19
     - snr
     - data
     - reciprocal step width ``DeltaW + 3`` to ``DeltaW - 3``
     - killed
   * - 21
     - stat
     - control
     - ``pub_err_q`` ``!=`` to ``==``
     - killed
   * - 22
     - stat
     - data
     - zone change ``!=`` to ``==``
     - killed
   * - 23
     - csr
     - control
     - counter ``+`` to ``-``
     - killed
   * - 24
     - csr
     - control
     - ``stat_rd_req_o`` to 0
     - killed
   * - 25
     - csr
     - data
     - ``irq_status_d & irq_enable_d`` to ``|``
     - killed
   * - 26
     - csr
     - data
     - reset value of ``zone_q`` to 1
     - equivalent, eqy
   * - 27
     - tnr
     - control
     - ``rd_take`` ``state_q == F_RUN`` to ``!=``
     - equivalent, eqy
   * - 28
     - tnr
     - control
     - ``rsp_err_o`` ``&&`` to ``||``
     - killed
   * - 29
     - tnr
     - data
     - read address increment to decrement
     - killed
   * - 30
     - tnr
     - data
     - reset value of ``active_q`` to 1
     - killed
   * - 31
     - stat
     - control
     - zone run ``change`` ``&&`` to ``||``
     - killed

New test
--------

Row 13 lets the even metric register of the merge window load in every cycle without a beat while the beat index is even. The index reads as even in such a cycle when the idle payload carries a start-of-frame flag, and the register then holds garbage when the odd beat writes the pair to the line buffer. The merge testbench drove the last beat, or zero, in idle cycles, so the flag never appeared. It now drives random bits on the whole input beat in every cycle without valid, during gaps and while draining, because the payload of such a cycle is undefined. The unmodified RTL passes, and the mutant fails with an output mismatch.

Equivalence proofs
------------------

Every proof is an eqy file in ``dv/mutants/eqy/``, named after its row. It reads the module that holds the fault, from the original tree as gold and from the mutant copy as gate (``@GOLD@`` and ``@GATE@`` stand for the two tree roots). The script writes the file with both roots filled in to ``build/mutants/eqy/`` and runs it there. Only ``DONE (PASS, rc=0)`` counts. A failed, unknown or timed-out partition fails the row.

- Row 2 (inu_rx_exposure). ``past_eol_q`` is read only together with ``in_line_q``, and every cycle that sets ``in_line_q`` also writes ``past_eol_q``, so its reset value never reaches an output. Because the equivalence rests on that invariant, ``past_eol_q``, ``in_line_q`` and their next-state nets are left out of the matching. One partition then holds both registers of both designs. The sat strategy (induction at depth 5) proves it and every other partition. An sby strategy with ``abc pdr`` follows as a fallback for a partition that induction cannot close, and was the only strategy of this file before. It proves every partition as well, in about half again the time.
- Row 18 (inu_snr_front). At ``t - y + 4`` equal to 4 both branches of the clamp give 4. The submodules of inu_snr_front are the same text in both designs and are black boxes, which keeps the proof to that module. The sat strategy proves it in well under a minute.
- Row 26 (inu_csr_bus). ``zone_q`` is read only in the ``ST_STAT`` state of the APB sequencer, and every step into ``ST_STAT`` loads it, so its reset value never reaches an output. As for row 2, ``zone_q``, ``state_q`` and their next-state nets leave the matching, so that one partition holds both registers of both designs, and the submodules are black boxes. The file reads inu_csr_bus, which holds the sequencer since inu_csr was partitioned. The sat strategy proves every partition except the one of ``stat_rd_req_o``, which the pdr strategy proves, in under two minutes in all. Run on a copy that also loads ``zone_q`` from the histogram decode instead of the zone decode, the file reports ``begin_xfer``, ``div_start``, ``prdata_d``, ``pready_d``, ``pslverr_d`` and ``stat_rd_req_o`` as not equivalent. Both runs of the file on inu_csr_bus were made by hand, outside ``make mutants``.
- Row 27 (inu_tnr). ``rd_take`` feeds only the ``reads_inside_read_buffer`` assertion. The RTL is read without ``SYNTHESIS``, so the mutated net is elaborated. Yosys drops concurrent assertions on reading, the net then drives nothing, and the sat strategy proves equality, with the submodules as black boxes.

We checked that the setups can fail, outside ``make mutants``. Run on the mutant of row 17 (``step_flush``, same module), the row 18 file reported the ``step_flush`` partition as not equivalent, when it still read the whole of inu_snr. The row 2 file run on a copy where the reset value of ``in_line_q`` is 1 instead fails on ``cnt_next`` and ``abort_d``.

Waiver
------

Row 16 (``s0_valid_q`` reset to 1 in inu_snr) is waived. After reset the mutant sends one extra step into the line buffer from the stage-0 registers. Those registers have no reset, but they load on every clock edge while reset is held. The control state they load from is in reset at that point, so the extra step is a read of word 0 with no emit flag. It updates the code and slot registers of the line buffer and shifts the window, and the first two rows of the next frame, which emit nothing, overwrite all of that. No output changes, provided the internal reset spans at least one clock edge. It always does, because it is released through the two-stage synchronizer, so no test within the reset contract of the interface specification can tell the mutant apart. eqy cannot prove this. Its partitions start both designs from free states, and the extra step has to be followed through the line buffer RAM and the window pipeline, which exceeds what the sby strategy finishes in reasonable time on this module.

Run
---

``make mutants`` ran all 30 rows as part of ``.ci/run`` on two cores and ended with ``30 passed, 0 failed``. Of these rows 25 were killed, four were proved equivalent and one was waived. That run was on the present RTL, with rows 16 to 18 in ``inu_snr_front`` and row 27 in ``inu_tnr_ctrl``. The README gives the time of this step in the last ``.ci/run``, most of which goes to the eqy proofs and the builds of the copies.

Row 8 was proved equivalent in earlier runs, because ``read_once_q`` then fed only the ``line_read_once`` assertion. The reader assertions of the ring-queue contract now read it too, and ``unit/stg`` kills the mutant with ``return_of_line_in_read``, so its verdict and eqy file were removed. The full run above has that verdict. Note that row 8 changes a register of the simulation-only code of ``inu_stg_queue``, which synthesis never sees, so its kill shows that the assertions read that register, not that the testbench catches a fault of the design.

An earlier run counted the four inu_csr rows as kills without testing them, because their copies lacked ``sw/`` and the testbench's preparation step failed before the build. The script now copies ``sw/`` and counts a failed preparation step as no kill, and the run above tested those rows: rows 23 to 25 are killed by ``unit/csr``, and row 26 survives and is proved equivalent.
