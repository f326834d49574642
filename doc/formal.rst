Formal verification
===================

We prove the control properties that random simulation reaches least often on four units, each at a small size and with free inputs held to the unit's contract by assumptions. Every unit has a harness in ``formal/`` that instantiates it, keeps a small model beside it and states each property twice: as a one-expression assertion for SymbiYosys (under ``FORMAL``) and as concurrent SVA for Verilator. The same harness runs in a Verilator testbench with random stimulus that obeys the contract, in which the assumptions are checked as assertions, so a testbench that breaks the contract fails.

``make formal`` runs every proof and cover task and three seeds of every testbench, as many at a time as there are cores, prints one line per job, and ends with ``N passed, N failed``. An undecided proof (UNKNOWN or TIMEOUT), a failure, an elaboration error and a missing result all count as failures and make the target exit non-zero. Logs and traces are written to ``build/formal``.

Results
-------

.. list-table::
   :header-rows: 1

   * - Unit and size
     - Property
     - Proof
     - Engine
   * - ``inu_fifo``, depth 4 and 3, 8-bit words
     - Level follows pushes and pops, never exceeds the depth, full and empty flags match the level. The n-th word pushed is the n-th popped, for a free n, so no word is lost, duplicated or reordered.
     - unbounded
     - abc pdr
   * - ``inu_csr_ctx``, three contexts
     - A context is never allocated while busy. Busy and allocation-ok match a model in which both holds must be released (or the context dropped). Error bits match a model, are zero after allocation, and the first-rise counts match.
     - unbounded
     - abc pdr
   * - ``inu_mem``
     - At most 16 read bursts are outstanding on AXI. Every grant goes to a requesting client, one per direction. W beats follow AW order (each beat carries its stream in data bit 0, and WLAST falls on beat 16). Every pop belongs to a granted burst. AR, AW and W hold valid and payload until ready. Read data and write responses are routed by ID. A grant goes to the smaller slack among the requests that were already up in the cycle before, a tie to the stream not granted last, and while a ring write is urgent nothing but the ring write is granted.
     - unbounded
     - smtbmc yices, k-induction at depth 4
   * - ``inu_mem``, AXI always ready
     - A read request waits at most 4 cycles while fewer than 16 reads are outstanding and no ring write is urgent (a ring burst waits for its W data, or the ring asks with less than a burst of room). A write request waits at most 90 cycles. A wait restarts when the other stream wins on strictly smaller slack, and a write wait also when an urgent ring write wins, both of which the arbitration allows without bound. Every property of the row above holds here too.
     - unbounded
     - smtbmc yices, k-induction at depth 6
   * - ``inu_stg_queue``, 128 slots (its only size)
     - A slot is read only after the write response of its last burst and only while not marked bad. A slot is allocated again only after it was read back, skipped or released.
     - bounded, depth 40
     - abc bmc3

Cover tasks show that the proofs are not vacuous: a tracked word leaving a full FIFO, all three contexts busy, 16 reads outstanding, five write bursts between AW and the last W beat, a read that waits 2 cycles, a reference write that waits longer than a burst, and a read and a release of the tracked ring slot. The ``inu_mem`` covers run both with a free and with an always-ready memory, except the five bursts, which need a W stall.

The ``inu_mem`` payload is narrowed in the harness to two address bits, seven slack bits and two data bits, because every bit of a payload takes the same path. Seven slack bits cover both sides of the ring urgency threshold.

Helper invariants of ``inu_mem``
--------------------------------

The ``inu_mem`` properties are not inductive on their own, because the model's counts and its write-order shadow can start an induction step in states that the master never reaches. The harness therefore asserts helper invariants that tie the model to the master's registers, which it reads by hierarchical name. They are proved together with the properties and are never assumed, and the Verilator testbench checks them as well.

.. list-table::
   :header-rows: 1

   * - Helper
     - States
   * - ``model_reads``
     - The master's read count equals the bursts outstanding on AXI plus the one in the AR register, equals the model's count of granted reads, and is at most 16.
   * - ``model_order``
     - From its head, the order queue holds the streams of the shadow's bursts, skipping the shadow's head while that burst's last beat waits in the W register. The queue and the AW register hold at most four bursts, the queue pointers agree with its level, and the ring backlog equals the ring bursts in the queue.
   * - ``model_w_reg``
     - The master's beat count is the model's plus the beat in the W register, WLAST is set exactly when that count is back at zero, the W register carries the stream of the shadow's head, and the count is zero while the queue is empty.
   * - ``model_pops``
     - The beats that each stream still owes equal the model's count: 16 for a burst in the AW register and for each queued burst, less the beats of the head burst already loaded into W.
   * - ``model_last``
     - The model's last read and write grants equal the master's AR and AW IDs.
   * - ``model_wait``, always-ready run only
     - A waiting read has been seen by the master, has waited at most 2 cycles, and wins the next tie once it has waited 2. A write's wait, plus the beats that W must still load, plus 18 while the other stream can still win a tie, is at most 82.

The write helper gives a bound of 82 cycles, below the 90 of the property: 64 beats of four queued bursts, and one lost tie, which costs a burst and two cycles. Long waits are reached. With ``WR_WAIT_MAX`` lowered to 72, ``abc bmc3`` fails ``wait_bound`` at step 83, and with 81 it passes to depth 100.

A ``model_*`` helper can fail on a change of the master's bookkeeping that leaves every property true (a read count that never falls, for example, issues too few reads but never too many). Such a helper is rewritten with the change, never dropped to let a proof pass.

The urgency of the ring write is read from the master, as the wait bounds do, because it depends on the beat that the W register holds. ``model_order`` ties the ring backlog behind it to the shadow.

The unbounded proofs add no assumption. The harness assumes, as before, the interface contract and one tagging rule:

- Read data come only while a read burst is outstanding, write responses only while one is owed, and both carry ID 0 or 1.
- A client holds its request and payload until it is granted.
- Each write client's data carry its stream in bit 0. The master never looks at write data, so fixing one bit loses no behaviour, and it lets the harness check W order.
- In the always-ready run, AWREADY, WREADY and ARREADY are high.

The count of owed write responses stays at 15 once it gets there, so from then on the harness allows B in any cycle. The earlier bounded proofs never reached 16 unanswered bursts, and a count that wrapped at 16 would have held B back. The master keeps no state for B, so this widens what is proved.

Engines
-------

The ``inu_mem`` proofs close by k-induction on ``smtbmc yices`` in 3 s (safety) and 3 s (always-ready run) on one core, and the two cover tasks take 6 s and 4 s. Induction already succeeds at depth 2 and 3, and the tasks run at 4 and 6 for margin. They replace bounded proofs at depths 24 and 20, which took 55 s and 13 s on ``abc bmc3`` on the same core. ``abc pdr`` does not converge on this harness. Without the helpers it proved every property except ``w_pop_granted`` within 15 minutes (``w_order`` took 8), and with them a one-minute run had not proved the helpers.

The bounded proof of ``inu_stg_queue`` runs on ``abc bmc3``, which checks the same number of steps as ``smtbmc`` at the same depth and was the fastest engine on every bounded proof. We timed the engines that sby offers on one core each. The cover tasks stay on ``smtbmc yices``, which also gives their traces, and take a few seconds.

.. list-table::
   :header-rows: 1

   * - Proof
     - smtbmc yices
     - smtbmc bitwuzla
     - smtbmc boolector
     - abc bmc3
   * - ``inu_stg_queue``, depth 40
     - 58 s
     - 146 s (earlier revision)
     - no result after 5 minutes (earlier revision)
     - 15 s

The bitwuzla and boolector runs of ``inu_stg_queue`` were made before its last RTL change, on which yices took 73 s and ``abc bmc3`` 7 s. After the release marks replaced the release walk in the queue, ``abc bmc3`` took 31 s at depth 40 in two parallel jobs on a shared machine, and the other engines were not run again. ``abc pdr`` runs only the unbounded FIFO and context proofs.

Planted faults
--------------

Each fault below was applied to a copy of ``inu_mem.sv`` and run against the two proof tasks, outside ``make formal``. An induction failure leaves the proof undecided (UNKNOWN), which ``make formal`` counts as a failure, and names the first helper or property that breaks. To see a trace from reset, the same copy was also checked with ``abc bmc3`` to depth 24 (8 where the proof already failed at step 3, 30 for the never-falling read count) on a harness with the helpers removed, so that the trace shows a stated property failing.

.. list-table::
   :header-rows: 1

   * - Fault (old text, new text)
     - Safety
     - Always-ready run
     - Stated property from reset
   * - 17 reads: ``rd_out_q < OutW'(MaxReadOut)`` to ``<=``
     - UNKNOWN, ``model_reads``
     - UNKNOWN, ``model_reads``
     - ``read_limit`` fails at step 21
   * - 15 reads: ``rd_out_q < OutW'(MaxReadOut)`` to ``< OutW'(MaxReadOut - 1)``
     - PASS (fewer reads are safe)
     - UNKNOWN, ``model_wait``
     - ``wait_bound`` fails at step 22 (always-ready)
   * - mutant row 9: ``aw_valid_q && m_axi_awready_i`` to ``||``
     - FAIL at step 3, ``w_pop_granted``
     - FAIL at step 3, ``w_pop_granted``
     - ``w_pop_granted`` fails at step 3
   * - mutant row 10: ``ar_valid_q <= 1'b0`` to ``1'b1``
     - UNKNOWN, ``model_reads``
     - FAIL at step 5, ``model_reads``
     - ``read_limit`` fails at step 21
   * - mutant row 11: read count decrement to increment
     - UNKNOWN, ``model_reads`` (the stated properties hold)
     - UNKNOWN, ``model_reads``
     - ``wait_bound`` fails at step 22 (always-ready)
   * - five bursts for W: ``< OrderDepth`` to ``<= OrderDepth``
     - UNKNOWN, ``model_order``
     - UNKNOWN, ``model_order``
     - ``w_order`` fails at step 11
   * - slack compare reversed in ``pick_second``
     - FAIL at step 3, ``arbitration``
     - FAIL at step 3, ``arbitration``
     - ``arbitration`` fails at step 3
   * - tie to the stream granted last: ``pick = !last_second`` to ``last_second``
     - FAIL at step 3, ``arbitration``
     - FAIL at step 3, ``arbitration``
     - ``arbitration`` fails at step 3
   * - reads while the ring is urgent: ``!ring_urgent`` dropped from ``ar_take``
     - FAIL at step 3, ``arbitration``
     - FAIL at step 3, ``arbitration``
     - ``arbitration`` fails at step 3
   * - W at half rate: ``(!w_valid_q || m_axi_wready_i)`` to ``!w_valid_q``
     - PASS (slower W is safe)
     - UNKNOWN, ``model_wait``
     - not reached, because a write wait past 90 cycles needs a trace of about 100 steps, and ``abc bmc3`` had reached step 37 when it was stopped after 9 minutes

What is left out
----------------

- The ``inu_stg_queue`` proof is bounded. Unbounded runs with abc pdr did not converge within ten minutes, and the harness does not yet carry the helper invariants that k-induction would need.
- Slot reuse in ``inu_stg_queue`` needs 129 allocations, far beyond depth 40, so within the bound it holds only vacuously. It is checked in the Verilator testbench, which reuses the tracked slot tens of times per seed.
- The ``inu_mem`` wait bounds are proved with AXI always ready only. With a slow memory a wait has no bound, since the master cannot issue what the memory does not take.
- Reads can wait without bound while the ring write stays urgent. This is the arbitration's intent, so the read wait bound excuses it rather than proving it away.
- That each ring slot is read at most once per write belongs to the ring reader (``inu_stg_rd``), which is not in the harness. The queue harness assumes it.
- The queue harness does not model the join. Frame ends and frame events are free, limited only to a valid head, a short-frame queue with room and the five listed event kinds, which are all that ``inu_rx`` sends.
- Settings copies of the contexts are not proved.
- A ring slot counts as released when the free pointer passes it inside a released range, which the harness takes from the queue's own logic, so the proof does not check which slots a release covers. The ring reader pipeline model (``make model``) and the ``release_reuse`` case of the ``inu_stg`` unit testbench check that. The writer contract of the harness lets a line go only to a long frame that takes lines, as the ring writer does.
