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
     - At most 16 read bursts are outstanding on AXI. Every grant goes to a requesting client, one per direction. W beats follow AW order (each beat carries its stream in data bit 0, and WLAST falls on beat 16). Every pop belongs to a granted burst. AR, AW and W hold valid and payload until ready. Read data and write responses are routed by ID.
     - bounded, depth 24
     - abc bmc3
   * - ``inu_mem``, AXI always ready
     - A read request waits at most 4 cycles while fewer than 16 reads are outstanding and no ring write is urgent (slack under 49 beats). A wait restarts when the other stream wins on strictly smaller slack, or an urgent ring write wins, both of which the arbitration allows without bound.
     - bounded, depth 20
     - abc bmc3
   * - ``inu_stg_queue``, 128 slots (its only size)
     - A slot is read only after the write response of its last burst and only while not marked bad. A slot is allocated again only after it was read back, skipped or released.
     - bounded, depth 40
     - abc bmc3

Cover tasks show that the proofs are not vacuous: a tracked word leaving a full FIFO, all three contexts busy, 16 reads outstanding, five write bursts between AW and the last W beat, and a read and a release of the tracked ring slot.

The ``inu_mem`` payload is narrowed in the harness to two address bits, seven slack bits and two data bits, because every bit of a payload takes the same path. Seven slack bits cover both sides of the ring urgency threshold.

Engines
-------

The bounded proofs run on ``abc bmc3``, which checks the same number of steps as ``smtbmc`` at the same depth and was the fastest engine on every one of them. We timed the engines that sby offers on one core each. The cover tasks stay on ``smtbmc yices``, which also gives their traces, and take a few seconds.

.. list-table::
   :header-rows: 1

   * - Proof
     - smtbmc yices
     - smtbmc bitwuzla
     - smtbmc boolector
     - abc bmc3
   * - ``inu_mem`` safety, depth 24
     - 138 s
     - 66 s
     - 307 s
     - 48 s
   * - ``inu_mem`` progress, depth 20
     - 15 s
     - not run
     - not run
     - 3 s
   * - ``inu_stg_queue``, depth 40
     - 58 s
     - 146 s (earlier revision)
     - no result after 5 minutes (earlier revision)
     - 15 s

The yices times of ``inu_mem`` are from ``make formal`` with two jobs on two cores. The bitwuzla and boolector runs of ``inu_stg_queue`` were made before its last RTL change, on which yices took 73 s and ``abc bmc3`` 7 s. After the release marks replaced the release walk in the queue, ``abc bmc3`` took 31 s at depth 40 in two parallel jobs on a shared machine, and the other engines were not run again. With the ``aw_fire`` fault of mutant row 9 in a copy of ``inu_mem``, both ``abc bmc3`` and ``smtbmc yices`` fail the safety proof at step 3 on ``w_pop_granted``. ``abc pdr`` does not converge on these harnesses (see below), so it runs only the unbounded FIFO and context proofs.

What is left out
----------------

- The ``inu_mem`` and ``inu_stg_queue`` proofs are bounded. Unbounded runs with abc pdr did not converge within ten minutes, and the harnesses do not yet carry the helper invariants that k-induction would need.
- Slot reuse in ``inu_stg_queue`` needs 129 allocations, far beyond depth 40, so within the bound it holds only vacuously. It is checked in the Verilator testbench, which reuses the tracked slot tens of times per seed.
- The write wait bound of ``inu_mem`` (90 cycles with four bursts queued for W) exceeds the depth and is checked only in the always-ready Verilator run.
- Reads can wait without bound while the ring write stays urgent. This is the arbitration's intent, so the read wait bound excuses it rather than proving it away.
- That each ring slot is read at most once per write belongs to the ring reader (``inu_stg_rd``), which is not in the harness. The queue harness assumes it.
- The queue harness does not model the join. Frame ends and frame events are free, limited only to a valid head and a short-frame queue with room.
- Settings copies of the contexts are not proved.
- A ring slot counts as released when the free pointer passes it inside a released range, which the harness takes from the queue's own logic, so the proof does not check which slots a release covers. The ring reader pipeline model (``make model``) and the ``release_reuse`` case of the ``inu_stg`` unit testbench check that. The writer contract of the harness lets a line go only to a long frame that takes lines, as the ring writer does.
